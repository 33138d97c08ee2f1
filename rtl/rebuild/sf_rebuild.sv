// Init-list player, rebuild walk and the maintenance ports of both groups
`include "sf_assert.svh"

module sf_rebuild
  import sf_pkg::*;
#(
    parameter int unsigned StepDepth   = MaintDepth,
    parameter int unsigned WindowDepth = 256
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           enable_i,
    input rebuild_cfg_t                   rebuild_cfg_i,
    input pop_cfg_t                       pop_cfg_i,
    input chan_state_e  [NumChannels-1:0] chan_state_i,

    // Init-list RAM read port
    output logic                      init_rd_en_o,
    output logic [ InitAddrWidth-1:0] init_rd_addr_o,
    input  logic [InitEntryWidth-1:0] init_rd_data_i,

    // Player commands to the issue stages
    output logic [NumGroups-1:0] inj_valid_o,
    output inj_cmd_t [NumGroups-1:0] inj_cmd_o,
    input logic [NumGroups-1:0] inj_ready_i,
    input logic [NumGroups-1:0] player_rewind_i,
    output logic [NumGroups-1:0][InitPosWidth-1:0] player_pos_o,
    input logic [NumGroups-1:0][InitPosWidth-1:0] player_rewind_pos_i,
    input logic [NumGroups-1:0] player_held_i,
    input logic [NumGroups-1:0][InitRetireLanes-1:0] player_retire_i,
    input logic [NumGroups-1:0][InitRetireLanes-1:0][InitPosWidth-1:0] player_retire_pos_i,

    // Mode register reads
    input logic [NumGroups-1:0]                       mrr_valid_i,
    input logic [NumGroups-1:0][NumChannels-1:0][7:0] mrr_data_i,

    // Channel state changes
    output logic              rb_set_valid_o,
    output logic        [2:0] rb_set_chan_o,
    output chan_state_e       rb_set_state_o,

    // Walk position per group
    output logic      [NumGroups-1:0] walk_active_o,
    output walk_pos_t [NumGroups-1:0] watermark_o,

    // Join handshake through the register block and the schedulers
    output logic                 join_req_o,
    input  logic                 join_ack_i,
    output logic                 join_refresh_o,
    input  logic [NumGroups-1:0] join_refresh_done_i,
    input  logic                 quiesce_i,

    // Scrub steps from the RAS unit
    input  logic      [NumGroups-1:0] scrub_req_valid_i,
    input  mnt_req_t  [NumGroups-1:0] scrub_req_i,
    output logic      [NumGroups-1:0] scrub_req_ready_o,
    output logic      [NumGroups-1:0] scrub_done_valid_o,
    output mnt_done_t [NumGroups-1:0] scrub_done_o,

    // Maintenance port of each scheduler
    output logic      [NumGroups-1:0] mnt_req_valid_o,
    output mnt_req_t  [NumGroups-1:0] mnt_req_o,
    input  logic      [NumGroups-1:0] mnt_req_ready_i,
    input  logic      [NumGroups-1:0] mnt_done_valid_i,
    input  mnt_done_t [NumGroups-1:0] mnt_done_i,

    output rebuild_status_t status_o,
    output rebuild_end_t    rebuild_end_o
);

  // Init-list player; during a rebuild it starts from the walk and sends to c alone
  logic                     player_busy;
  logic                     player_done;
  logic                     player_start;
  logic                     player_stop;
  logic                     player_isolate;
  logic     [          2:0] rebuild_chan;
  logic                     walk_start;
  logic                     walk_busy;
  logic     [NumGroups-1:0] player_valid;
  inj_cmd_t [NumGroups-1:0] player_cmd;

  assign player_start = walk_start || (rebuild_cfg_i.init_start && !walk_busy);

  sf_rebuild_player u_player (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (player_start),
      .stop_i      (player_stop),
      .length_i    (rebuild_cfg_i.init_len),
      .rd_en_o     (init_rd_en_o),
      .rd_addr_o   (init_rd_addr_o),
      .rd_data_i   (init_rd_data_i),
      .inj_valid_o (player_valid),
      .inj_cmd_o   (player_cmd),
      .inj_ready_i (inj_ready_i),
      .inj_pos_o   (player_pos_o),
      .rewind_i    (player_rewind_i),
      .rewind_pos_i(player_rewind_pos_i),
      .held_i      (player_held_i),
      .retire_i    (player_retire_i),
      .retire_pos_i(player_retire_pos_i),
      .busy_o      (player_busy),
      .done_o      (player_done)
  );

  // Killed channels are taken out of every list command
  always_comb begin
    inj_valid_o = player_valid;
    inj_cmd_o   = player_cmd;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (player_isolate) begin
        inj_cmd_o[g].chan_mask = NumChannels'(1'b1) << rebuild_chan;
      end
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (chan_state_i[c] == CH_KILLED) begin
          inj_cmd_o[g].chan_mask[c] = 1'b0;
        end
      end
    end
  end

  // Rebuild walk
  logic     [NumGroups-1:0]       step_valid;
  mnt_req_t [NumGroups-1:0]       step;
  logic     [NumGroups-1:0]       step_ready;
  logic     [NumGroups-1:0]       step_done_valid;
  logic                           walk_done;
  logic     [NumGroups-1:0][31:0] walk_position;

  sf_rebuild_walk #(
      .StepDepth  (StepDepth),
      .WindowDepth(WindowDepth)
  ) u_walk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .rebuild_cfg_i      (rebuild_cfg_i),
      .pop_cfg_i          (pop_cfg_i),
      .chan_state_i       (chan_state_i),
      .player_start_o     (walk_start),
      .player_stop_o      (player_stop),
      .player_isolate_o   (player_isolate),
      .chan_o             (rebuild_chan),
      .player_busy_i      (player_busy),
      .join_req_o         (join_req_o),
      .join_ack_i         (join_ack_i),
      .join_refresh_o     (join_refresh_o),
      .join_refresh_done_i(join_refresh_done_i),
      .set_valid_o        (rb_set_valid_o),
      .set_chan_o         (rb_set_chan_o),
      .set_state_o        (rb_set_state_o),
      .active_o           (walk_active_o),
      .watermark_o        (watermark_o),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .step_ready_i       (step_ready),
      .step_done_valid_i  (step_done_valid),
      .step_done_i        (mnt_done_i),
      .busy_o             (walk_busy),
      .done_o             (walk_done),
      .position_o         (walk_position),
      .end_o              (rebuild_end_o)
  );

  // Maintenance ports
  for (genvar g = 0; g < NumGroups; g++) begin : g_mnt
    sf_rebuild_mnt u_mnt (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .walk_valid_i      (step_valid[g]),
        .walk_req_i        (step[g]),
        .walk_ready_o      (step_ready[g]),
        .walk_done_valid_o (step_done_valid[g]),
        .quiesce_i         (quiesce_i),
        .scrub_valid_i     (scrub_req_valid_i[g]),
        .scrub_req_i       (scrub_req_i[g]),
        .scrub_ready_o     (scrub_req_ready_o[g]),
        .scrub_done_valid_o(scrub_done_valid_o[g]),
        .mnt_valid_o       (mnt_req_valid_o[g]),
        .mnt_req_o         (mnt_req_o[g]),
        .mnt_ready_i       (mnt_req_ready_i[g]),
        .mnt_done_valid_i  (mnt_done_valid_i[g]),
        .mnt_done_kind_i   (mnt_done_i[g].kind)
    );
  end

  assign scrub_done_o = mnt_done_i;

  // MRR results
  logic [NumGroups-1:0][NumChannels-1:0][7:0] mrr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrr_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (mrr_valid_i[g]) begin
          // A rebuild list reads the rebuilt channel alone, so the others keep their values
          for (int unsigned c = 0; c < NumChannels; c++) begin
            if (!walk_busy || rebuild_chan == 3'(c)) begin
              mrr_q[g][c] <= mrr_data_i[g][c];
            end
          end
        end
      end
    end
  end

  always_comb begin
    status_o              = '0;
    status_o.init_busy    = player_busy;
    status_o.init_done    = player_done;
    status_o.rebuild_busy = walk_busy;
    status_o.rebuild_done = walk_done;
    status_o.mrr_value    = mrr_q;
    status_o.walk_pos     = walk_position;
  end

  `SF_ASSERT_NEVER(PlayerDuringWalk,
                   player_busy && walk_busy && inj_valid_o != '0 && walk_active_o != '0, clk_i,
                   rst_ni)
  `SF_COVER(MrrCaptured, mrr_valid_i != '0, clk_i, rst_ni)

endmodule
