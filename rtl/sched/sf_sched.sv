// Per-group command scheduler. Requests enter through a one-cycle enqueue stage that finds
// their blocker (the youngest queued write to the line) and their row-hit state. The pick
// runs in two registered stages: a candidate per bank in each queue side, then one column
// and one row command across banks, itself in two levels (a winner per rank and bank group,
// then across the groups), with refresh, power and quiesce handled per rank.
`include "sf_assert.svh"

module sf_sched
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    // Queue and step depths. The package values are the product's and the maxima that the index
    // and slot widths at the ports are sized for.
    parameter int unsigned ReadDepth       = ReadQueueDepth,
    parameter int unsigned WriteDepth      = WriteQueueDepth,
    parameter int unsigned MaintReadDepth  = MaintRdDepth,
    parameter int unsigned MaintWriteDepth = MaintWrDepth,
    parameter int unsigned StepDepth       = MaintDepth,

    // Ranks held in the bank state, from rank 0 up. The product holds every rank. A layout piece
    // of the bank state holds fewer, and the population must then not name the others.
    parameter int unsigned Ranks = MaxRanks
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input pop_cfg_t    pop_cfg_i,
    input timing_cfg_t timing_cfg_i,
    input sched_cfg_t  sched_cfg_i,
    input logic        enable_i,

    // Host requests
    input  logic                           rd_req_valid_i,
    input  host_rd_req_t                   rd_req_i,
    output logic                           rd_req_ready_o,
    input  logic                           wr_req_valid_i,
    input  host_wr_req_t                   wr_req_i,
    output logic                           wr_req_ready_o,
    output logic                           wdb_free_valid_o,
    output logic         [WdbIdxWidth-1:0] wdb_free_slot_o,

    // Maintenance steps
    input  logic      mnt_req_valid_i,
    input  mnt_req_t  mnt_req_i,
    output logic      mnt_req_ready_o,
    output logic      mnt_done_valid_o,
    output mnt_done_t mnt_done_o,

    // Maintenance data buffer: written by the data path, read by the issue stage
    input  logic                   mdb_wr_valid_i,
    input  logic [MdbIdxWidth-1:0] mdb_wr_slot_i,
    input  logic [  LineWidth-1:0] mdb_wr_data_i,
    input  logic                   mdb_wr_ue_i,
    input  logic                   mdb_wr_mismatch_i,
    input  logic                   mdb_rd_en_i,
    input  logic [MdbIdxWidth-1:0] mdb_rd_slot_i,
    output logic [  LineWidth-1:0] mdb_rd_data_o,

    // Refresh demand and issued row commands
    input  refresh_req_t [MaxRanks-1:0] refresh_req_i,
    output logic         [MaxRanks-1:0] rank_self_refresh_o,

    // Commands to the issue stage
    output sched_col_t col_cmd_o,
    output phy_row_t   row_cmd_o,

    // Retirement and retry from the issue stage
    input  logic                     rd_retire_valid_i,
    input  entry_id_t                rd_retire_i,
    input  logic                     wr_retire_valid_i,
    input  entry_id_t                wr_retire_i,
    input  logic                     col_requeue_valid_i,
    input  entry_id_t                col_requeue_i,
    input  logic                     pick_stop_i,
    input  logic                     banks_closed_i,
    output logic      [MaxRanks-1:0] close_ok_o,

    // Power-state commands, sent by the issue stage's power gate
    output phy_row_t power_want_o,
    input  logic     power_send_i,
    input  phy_row_t power_cmd_i,

    // Quiesce for a timing-set commit or a rebuild join
    input  logic quiesce_req_i,
    output logic quiesce_ack_o,
    output logic idle_o,

    // Rebuild join: wake every rank, then one REFab per rank while quiesced
    input  logic join_i,
    input  logic join_refresh_i,
    output logic join_refresh_done_o,
    output logic join_refresh_issue_o
);

  localparam int unsigned RdEntries = ReadDepth + MaintReadDepth;
  localparam int unsigned WrEntries = WriteDepth + MaintWriteDepth;
  localparam int unsigned WrSelWidth = $clog2(WrEntries);
  localparam int unsigned WrHostSelWidth = $clog2(WriteDepth);
  localparam int unsigned RdCountWidth = $clog2(NumRdEntries + 1);
  localparam int unsigned WrCountWidth = $clog2(NumWrEntries + 1);
  localparam int unsigned StepIdxWidth = $clog2(StepDepth);
  localparam int unsigned StepWaitWidth = $clog2(StepDepth + 1);
  localparam int unsigned MaintRdEntryWidth = $clog2(MaintReadDepth);
  localparam int unsigned MaintWrEntryWidth = $clog2(MaintWriteDepth);

  // Ports open one cycle after reset
  logic running_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Timing set registered on entry, off the CSR's path into the bank timers and the pick. The
  // active set changes only while both groups are quiesced, and the quiesce ends two cycles
  // after the copy, so the register always holds the set in force when a command can issue.
  timing_cfg_t timing_cfg_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_cfg_q <= '0;
    end else begin
      timing_cfg_q <= timing_cfg_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue stage
  // ---------------------------------------------------------------------------

  logic                                             host_accept;
  logic                                             mnt_accept;
  logic       [    MdbIdxWidth-1:0]                 mnt_accept_slot;
  logic       [MaintRdIdxWidth-1:0]                 mnt_accept_entry;
  logic                                             enq_busy;
  logic                                             enq_wr_valid;
  dram_addr_t                                       enq_wr_addr;
  logic       [    WdbIdxWidth-1:0]                 enq_wr_idx;
  logic       [      RdEntries-1:0]                 rd_valid;
  logic       [      WrEntries-1:0]                 wr_valid;
  logic       [                2:0]                 lookup_found;
  logic       [                2:0][WrIdxWidth-1:0] lookup_idx;
  logic       [                2:0]                 lookup_issued;
  dram_addr_t [                2:0]                 lookup_addr;
  alloc_t     [                1:0]                 rd_alloc;
  alloc_t     [                1:0]                 wr_alloc;
  logic                                             young_clear_valid;
  logic       [     WrIdxWidth-1:0]                 young_clear_idx;
  logic                                             fresh_act;
  dram_addr_t                                       fresh_addr;
  logic       [   SideIdxWidth-1:0]                 fresh_idx;
  logic                                             fresh_hit;
  logic       [   SideIdxWidth-1:0]                 fresh_hit_idx;
  logic       [       MaxRanks-1:0]                 enq_rank_busy;

  // ---------------------------------------------------------------------------
  // Registered picks
  // ---------------------------------------------------------------------------

  col_pick_t                                        col_q;
  logic                                             col_qq_valid;
  row_pick_t                                        row_q;
  logic                                             row_qq_valid;
  col_pick_t                                        col_pick;
  row_pick_t                                        row_pick;
  row_pick_t                                        row_next;
  row_pick_t                                        row_side;
  logic       [      SlotWidth-1:0]                 col_slot;
  sched_col_t                                       col_cmd_q;

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------

  logic                                             wb_valid;
  logic                                             wb_drop;
  logic       [    MdbIdxWidth-1:0]                 wb_slot;
  logic       [MaintWrIdxWidth-1:0]                 wb_entry;
  dram_addr_t                                       wb_addr;
  logic                                             wb_drain;
  logic       [ StepCountWidth-1:0]                 wb_wait_count;
  logic                                             wb_wait_aged;
  logic                                             wb_wait_any;
  logic                                             wb_wait_ready;
  logic                                             wb_poison;
  logic                                             wb_walk;
  logic                                             maint_busy;
  mnt_kind_e  [      StepDepth-1:0]                 maint_kind;

  sf_sched_maint #(
      .Depth  (StepDepth),
      .RdDepth(MaintReadDepth),
      .WrDepth(MaintWriteDepth)
  ) u_maint (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_ok_i       (running_q),
      .age_cap_i         (sched_cfg_i.age_cap),
      .mnt_req_valid_i   (mnt_req_valid_i),
      .mnt_req_i         (mnt_req_i),
      .mnt_req_ready_o   (mnt_req_ready_o),
      .accept_valid_o    (mnt_accept),
      .accept_slot_o     (mnt_accept_slot[StepIdxWidth-1:0]),
      .accept_entry_o    (mnt_accept_entry[MaintRdEntryWidth-1:0]),
      .rd_entry_valid_i  (rd_valid[RdEntries-1:ReadDepth]),
      .wr_entry_valid_i  (wr_valid[WrEntries-1:WriteDepth]),
      .read_alloc_valid_i(rd_alloc[1].valid),
      .read_alloc_slot_i (StepIdxWidth'(rd_alloc[1].slot)),
      .host_wr_valid_i   (enq_wr_valid),
      .host_wr_addr_i    (enq_wr_addr),
      .host_wr_idx_i     (enq_wr_idx),
      .drain_i           (wb_drain),
      .wait_count_o      (wb_wait_count[StepWaitWidth-1:0]),
      .wait_aged_o       (wb_wait_aged),
      .wait_any_o        (wb_wait_any),
      .wait_ready_o      (wb_wait_ready),
      .wb_valid_o        (wb_valid),
      .wb_drop_o         (wb_drop),
      .wb_slot_o         (wb_slot[StepIdxWidth-1:0]),
      .wb_entry_o        (wb_entry[MaintWrEntryWidth-1:0]),
      .wb_addr_o         (wb_addr),
      .wb_poison_o       (wb_poison),
      .wb_walk_o         (wb_walk),
      .wr_retire_valid_i (wr_retire_valid_i),
      .wr_retire_maint_i (wr_retire_i.maint),
      .wr_retire_idx_i   (wr_retire_i.idx),
      .mdb_wr_valid_i    (mdb_wr_valid_i),
      .mdb_wr_slot_i     (mdb_wr_slot_i[StepIdxWidth-1:0]),
      .mdb_wr_data_i     (mdb_wr_data_i),
      .mdb_wr_ue_i       (mdb_wr_ue_i),
      .mdb_wr_mismatch_i (mdb_wr_mismatch_i),
      .mdb_rd_en_i       (mdb_rd_en_i),
      .mdb_rd_slot_i     (mdb_rd_slot_i[StepIdxWidth-1:0]),
      .mdb_rd_data_o     (mdb_rd_data_o),
      .mnt_done_valid_o  (mnt_done_valid_o),
      .mnt_done_o        (mnt_done_o),
      .kind_o            (maint_kind),
      .busy_o            (maint_busy)
  );

  // A reduced scheduler keeps the package widths at its ports
  if (StepIdxWidth < MdbIdxWidth) begin : g_step_pad
    assign mnt_accept_slot[MdbIdxWidth-1:StepIdxWidth] = '0;
    assign wb_slot[MdbIdxWidth-1:StepIdxWidth]         = '0;
  end
  if (StepWaitWidth < StepCountWidth) begin : g_wait_pad
    assign wb_wait_count[StepCountWidth-1:StepWaitWidth] = '0;
  end
  if (MaintRdEntryWidth < MaintRdIdxWidth) begin : g_rd_entry_pad
    assign mnt_accept_entry[MaintRdIdxWidth-1:MaintRdEntryWidth] = '0;
  end
  if (MaintWrEntryWidth < MaintWrIdxWidth) begin : g_wr_entry_pad
    assign wb_entry[MaintWrIdxWidth-1:MaintWrEntryWidth] = '0;
  end

  logic wb_alloc;
  assign wb_alloc = wb_valid && !wb_drop;

  // ---------------------------------------------------------------------------
  // Bank state
  // ---------------------------------------------------------------------------

  logic [NumFlatBanks-1:0]                                  bank_open;
  logic [NumFlatBanks-1:0]                                  bank_open_d;
  logic [NumFlatBanks-1:0][     RowWidth-1:0]               bank_row_d;
  logic [NumFlatBanks-1:0]                                  bank_close;
  logic [NumFlatBanks-1:0]                                  col_ok_rd;
  logic [NumFlatBanks-1:0]                                  col_ok_wr;
  logic [NumFlatBanks-1:0]                                  act_ok;
  logic [NumFlatBanks-1:0]                                  pre_ok;
  logic [    MaxRanks-1:0]                                  all_closed;
  logic [    MaxRanks-1:0]                                  all_act_ok;
  logic [    MaxRanks-1:0]                                  preab_ok;
  logic [    MaxRanks-1:0][     MaxBanks-1:0]               sb_closed;
  logic [    MaxRanks-1:0][     MaxBanks-1:0]               sb_act_ok;
  logic [    MaxRanks-1:0][     MaxBanks-1:0]               sb_pre_ok;
  logic [    MaxRanks-1:0]                                  any_ok;
  logic [    MaxRanks-1:0]                                  ref_ok;
  logic [    MaxRanks-1:0]                                  exit_ok;
  logic [    MaxRanks-1:0][              2:0]               faw_room;
  logic [    MaxRanks-1:0][              2:0]               faw_room_ahead;
  logic [NumFlatBanks-1:0]                                  col_ok_rd_next;
  logic [NumFlatBanks-1:0]                                  act_ok_next;
  logic [NumFlatBanks-1:0]                                  act_forced;
  logic [NumFlatBanks-1:0]                                  col_forced;
  logic [    MaxRanks-1:0]                                  rank_active;
  logic [    MaxRanks-1:0]                                  blk_act_rank;
  logic [    MaxRanks-1:0][     MaxBanks-1:0]               blk_act_sb;
  logic [    MaxRanks-1:0]                                  blk_cas_rank;
  logic [    MaxRanks-1:0][     MaxBanks-1:0]               blk_cas_sb;
  logic [    MaxRanks-1:0][MaxBankGroups-1:0][MaxBanks-1:0] act_block;

  for (genvar r = 0; r < MaxRanks; r++) begin : g_act_block
    assign act_block[r] = refresh_req_i[r].act_block;
  end

  sf_sched_bank #(
      .Ranks(Ranks)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_cfg_i    (timing_cfg_q),
      .col_pick_i      (col_q),
      .row_pick_i      (row_q),
      .banks_closed_i  (banks_closed_i),
      .rank_active_i   (rank_active),
      .blk_act_rank_i  (blk_act_rank),
      .blk_act_sb_i    (blk_act_sb),
      .blk_cas_rank_i  (blk_cas_rank),
      .blk_cas_sb_i    (blk_cas_sb),
      .act_block_i     (act_block),
      .bank_open_o     (bank_open),
      .bank_open_d_o   (bank_open_d),
      .bank_row_d_o    (bank_row_d),
      .close_o         (bank_close),
      .col_ok_rd_o     (col_ok_rd),
      .col_ok_wr_o     (col_ok_wr),
      .act_ok_o        (act_ok),
      .pre_ok_o        (pre_ok),
      .col_ok_rd_next_o(col_ok_rd_next),
      .act_ok_next_o   (act_ok_next),
      .act_forced_o    (act_forced),
      .col_forced_o    (col_forced),
      .all_closed_o    (all_closed),
      .all_act_ok_o    (all_act_ok),
      .preab_ok_o      (preab_ok),
      .sb_closed_o     (sb_closed),
      .sb_act_ok_o     (sb_act_ok),
      .sb_pre_ok_o     (sb_pre_ok),
      .any_ok_o        (any_ok),
      .ref_ok_o        (ref_ok),
      .exit_ok_o       (exit_ok),
      .faw_room_o      (faw_room),
      .faw_room_ahead_o(faw_room_ahead),
      .close_ok_o      (close_ok_o)
  );

  // ---------------------------------------------------------------------------
  // Enqueue stage: blockers and allocation
  // ---------------------------------------------------------------------------

  logic write_mode_q;
  logic read_hold_q;
  logic rd_bank_idle;

  sf_sched_enq #(
      .ReadDepth (ReadDepth),
      .WriteDepth(WriteDepth)
  ) u_enq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (running_q),
      .rd_req_valid_i     (rd_req_valid_i),
      .rd_req_i           (rd_req_i),
      .rd_req_ready_o     (rd_req_ready_o),
      .wr_req_valid_i     (wr_req_valid_i),
      .wr_req_i           (wr_req_i),
      .wr_req_ready_o     (wr_req_ready_o),
      .accept_o           (host_accept),
      .mnt_accept_i       (mnt_accept),
      .mnt_accept_slot_i  (mnt_accept_slot),
      .mnt_accept_entry_i (mnt_accept_entry),
      .mnt_req_i          (mnt_req_i),
      .wb_valid_i         (wb_valid),
      .wb_alloc_i         (wb_alloc),
      .wb_slot_i          (wb_slot),
      .wb_entry_i         (wb_entry),
      .wb_addr_i          (wb_addr),
      .wb_poison_i        (wb_poison),
      .wb_walk_i          (wb_walk),
      .lookup_addr_o      (lookup_addr),
      .lookup_found_i     (lookup_found),
      .lookup_idx_i       (lookup_idx),
      .lookup_issued_i    (lookup_issued),
      .rd_host_valid_i    (rd_valid[ReadDepth-1:0]),
      .bank_open_i        (bank_open),
      .bank_open_d_i      (bank_open_d),
      .bank_row_d_i       (bank_row_d),
      .act_ok_i           (act_ok_next),
      .col_ok_rd_i        (col_ok_rd_next),
      .rd_bank_idle_i     (rd_bank_idle),
      .read_open_i        (!write_mode_q && !read_hold_q),
      .rd_alloc_o         (rd_alloc),
      .wr_alloc_o         (wr_alloc),
      .young_clear_valid_o(young_clear_valid),
      .young_clear_idx_o  (young_clear_idx),
      .host_wr_valid_o    (enq_wr_valid),
      .host_wr_addr_o     (enq_wr_addr),
      .host_wr_idx_o      (enq_wr_idx),
      .fresh_act_o        (fresh_act),
      .fresh_addr_o       (fresh_addr),
      .fresh_idx_o        (fresh_idx),
      .fresh_hit_o        (fresh_hit),
      .fresh_hit_idx_o    (fresh_hit_idx),
      .rank_busy_o        (enq_rank_busy),
      .busy_o             (enq_busy)
  );

  // ---------------------------------------------------------------------------
  // Queue sides
  // ---------------------------------------------------------------------------

  logic                                         issue_wr;
  logic       [  WrIdxWidth-1:0]                issue_wr_idx;
  logic                                         requeue_wr;
  logic       [  WrIdxWidth-1:0]                requeue_wr_idx;
  logic                                         retire_wr;
  logic       [   WrEntries-1:0]                wr_open;
  logic       [   WrEntries-1:0]                wr_open_next;
  logic       [   WrEntries-1:0]                wr_counted_next;
  logic                                         host_open;
  logic                                         write_mode_next;
  logic       [   RdEntries-1:0]                rd_col_ready;
  logic       [   RdEntries-1:0]                rd_col_top;
  logic       [   RdEntries-1:0]                rd_col_over;
  logic       [   RdEntries-1:0]                rd_row_ready;
  logic       [   RdEntries-1:0]                rd_row_top;
  logic       [   RdEntries-1:0]                rd_row_over;
  logic       [   RdEntries-1:0]                rd_row_act;
  logic       [   RdEntries-1:0]                rd_other_hit;
  dram_addr_t [   RdEntries-1:0]                rd_addr;
  logic       [   RdEntries-1:0][SlotWidth-1:0] rd_slot;
  logic                                         rd_any_valid;
  logic                                         rd_any_issued;
  logic                                         rd_any_elig;
  logic                                         rd_host_aged;
  logic       [RdCountWidth-1:0]                rd_pend_count;
  logic       [    MaxRanks-1:0]                rd_rank_busy;
  logic       [   WrEntries-1:0]                wr_col_ready;
  logic       [   WrEntries-1:0]                wr_col_top;
  logic       [   WrEntries-1:0]                wr_col_over;
  logic       [   WrEntries-1:0]                wr_row_ready;
  logic       [   WrEntries-1:0]                wr_row_top;
  logic       [   WrEntries-1:0]                wr_row_over;
  logic       [   WrEntries-1:0]                wr_row_act;
  logic       [   WrEntries-1:0]                wr_other_hit;
  dram_addr_t [   WrEntries-1:0]                wr_addr;
  logic       [   WrEntries-1:0][SlotWidth-1:0] wr_slot;
  logic                                         wr_any_valid;
  logic                                         wr_any_issued;
  logic                                         wr_any_elig;
  logic                                         wr_host_aged;
  logic                                         wr_maint_aged;
  logic       [WrCountWidth-1:0]                wr_maint_count;
  logic       [   WrEntries-1:0]                wr_pend;
  logic       [WrCountWidth-1:0]                wr_pend_count;
  logic       [    MaxRanks-1:0]                wr_rank_busy;

  sf_sched_sides #(
      .ReadDepth      (ReadDepth),
      .WriteDepth     (WriteDepth),
      .MaintReadDepth (MaintReadDepth),
      .MaintWriteDepth(MaintWriteDepth)
  ) u_sides (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sched_cfg_i        (sched_cfg_i),
      .col_q_i            (col_q),
      .row_q_i            (row_q),
      .rd_retire_valid_i  (rd_retire_valid_i),
      .rd_retire_i        (rd_retire_i),
      .wr_retire_valid_i  (wr_retire_valid_i),
      .wr_retire_i        (wr_retire_i),
      .col_requeue_valid_i(col_requeue_valid_i),
      .col_requeue_i      (col_requeue_i),
      .rd_alloc_i         (rd_alloc),
      .wr_alloc_i         (wr_alloc),
      .young_clear_valid_i(young_clear_valid),
      .young_clear_idx_i  (young_clear_idx),
      .lookup_addr_i      (lookup_addr),
      .lookup_found_o     (lookup_found),
      .lookup_idx_o       (lookup_idx),
      .lookup_issued_o    (lookup_issued),
      .bank_close_i       (bank_close),
      .bank_open_i        (bank_open),
      .col_ok_rd_i        (col_ok_rd),
      .col_ok_wr_i        (col_ok_wr),
      .act_ok_i           (act_ok),
      .pre_ok_i           (pre_ok),
      .wr_open_i          (wr_open),
      .issue_wr_o         (issue_wr),
      .issue_wr_idx_o     (issue_wr_idx),
      .requeue_wr_o       (requeue_wr),
      .requeue_wr_idx_o   (requeue_wr_idx),
      .retire_wr_o        (retire_wr),
      .rd_col_ready_o     (rd_col_ready),
      .rd_col_top_o       (rd_col_top),
      .rd_col_over_o      (rd_col_over),
      .rd_row_ready_o     (rd_row_ready),
      .rd_row_top_o       (rd_row_top),
      .rd_row_over_o      (rd_row_over),
      .rd_row_act_o       (rd_row_act),
      .rd_other_hit_o     (rd_other_hit),
      .rd_addr_o          (rd_addr),
      .rd_slot_o          (rd_slot),
      .rd_valid_o         (rd_valid),
      .rd_any_valid_o     (rd_any_valid),
      .rd_any_issued_o    (rd_any_issued),
      .rd_any_elig_o      (rd_any_elig),
      .rd_host_aged_o     (rd_host_aged),
      .rd_pend_count_o    (rd_pend_count),
      .rd_rank_busy_o     (rd_rank_busy),
      .rd_bank_idle_o     (rd_bank_idle),
      .wr_col_ready_o     (wr_col_ready),
      .wr_col_top_o       (wr_col_top),
      .wr_col_over_o      (wr_col_over),
      .wr_row_ready_o     (wr_row_ready),
      .wr_row_top_o       (wr_row_top),
      .wr_row_over_o      (wr_row_over),
      .wr_row_act_o       (wr_row_act),
      .wr_other_hit_o     (wr_other_hit),
      .wr_addr_o          (wr_addr),
      .wr_slot_o          (wr_slot),
      .wr_valid_o         (wr_valid),
      .wr_any_valid_o     (wr_any_valid),
      .wr_any_issued_o    (wr_any_issued),
      .wr_any_elig_o      (wr_any_elig),
      .wr_host_aged_o     (wr_host_aged),
      .wr_maint_aged_o    (wr_maint_aged),
      .wr_maint_count_o   (wr_maint_count),
      .wr_pend_o          (wr_pend),
      .wr_pend_count_o    (wr_pend_count),
      .wr_rank_busy_o     (wr_rank_busy)
  );

  // ---------------------------------------------------------------------------
  // Ranks
  // ---------------------------------------------------------------------------

  phy_row_t    [MaxRanks-1:0] rank_cmd;
  rank_level_e [MaxRanks-1:0] rank_level;
  logic                       pipe_empty;
  logic                       pick_enable;
  logic                       quiesce_ack_q;

  sf_sched_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pop_cfg_i           (pop_cfg_i),
      .sched_cfg_i         (sched_cfg_i),
      .enable_i            (enable_i),
      .running_i           (running_q),
      .refresh_req_i       (refresh_req_i),
      .rank_self_refresh_o (rank_self_refresh_o),
      .queue_rank_busy_i   (rd_rank_busy | wr_rank_busy),
      .enq_rank_busy_i     (enq_rank_busy),
      .all_closed_i        (all_closed),
      .all_act_ok_i        (all_act_ok),
      .preab_ok_i          (preab_ok),
      .sb_closed_i         (sb_closed),
      .sb_act_ok_i         (sb_act_ok),
      .sb_pre_ok_i         (sb_pre_ok),
      .any_ok_i            (any_ok),
      .ref_ok_i            (ref_ok),
      .exit_ok_i           (exit_ok),
      .col_pick_valid_i    (col_pick.valid),
      .row_pick_valid_i    (row_pick.valid),
      .col_q_i             (col_q),
      .row_q_i             (row_q),
      .pipe_empty_i        (pipe_empty),
      .rank_cmd_o          (rank_cmd),
      .rank_level_o        (rank_level),
      .blk_act_rank_o      (blk_act_rank),
      .blk_act_sb_o        (blk_act_sb),
      .blk_cas_rank_o      (blk_cas_rank),
      .blk_cas_sb_o        (blk_cas_sb),
      .rank_active_o       (rank_active),
      .power_want_o        (power_want_o),
      .power_send_i        (power_send_i),
      .power_cmd_i         (power_cmd_i),
      .row_side_o          (row_side),
      .pick_stop_i         (pick_stop_i),
      .banks_closed_i      (banks_closed_i),
      .requeue_i           (col_requeue_valid_i),
      .pick_enable_o       (pick_enable),
      .quiesce_req_i       (quiesce_req_i),
      .quiesce_ack_o       (quiesce_ack_q),
      .issued_i            (rd_any_issued || wr_any_issued),
      .retire_i            (rd_retire_valid_i || wr_retire_valid_i),
      .join_i              (join_i),
      .join_refresh_i      (join_refresh_i),
      .join_refresh_done_o (join_refresh_done_o),
      .join_refresh_issue_o(join_refresh_issue_o)
  );

  // ---------------------------------------------------------------------------
  // Read and write modes
  // ---------------------------------------------------------------------------

  sf_sched_mode #(
      .WriteDepth     (WriteDepth),
      .MaintWriteDepth(MaintWriteDepth),
      .StepDepth      (StepDepth)
  ) u_mode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sched_cfg_i      (sched_cfg_i),
      .col_q_i          (col_q),
      .issue_wr_i       (issue_wr),
      .issue_wr_idx_i   (issue_wr_idx),
      .requeue_wr_i     (requeue_wr),
      .requeue_wr_idx_i (requeue_wr_idx),
      .rd_any_elig_i    (rd_any_elig),
      .rd_host_aged_i   (rd_host_aged),
      .rd_pend_count_i  (rd_pend_count),
      .wr_any_elig_i    (wr_any_elig),
      .wr_host_aged_i   (wr_host_aged),
      .wr_maint_aged_i  (wr_maint_aged),
      .wr_pend_count_i  (wr_pend_count),
      .wr_maint_count_i (wr_maint_count),
      .wr_pend_i        (wr_pend),
      .wb_wait_count_i  (wb_wait_count),
      .wb_wait_aged_i   (wb_wait_aged),
      .wb_wait_any_i    (wb_wait_any),
      .wb_wait_ready_i  (wb_wait_ready),
      .wb_take_i        (wb_valid),
      .wb_alloc_i       (wb_alloc),
      .wb_alloc_idx_i   (WrIdxWidth'(WriteDepth) + WrIdxWidth'(wb_entry)),
      .wb_drain_o       (wb_drain),
      .write_mode_o     (write_mode_q),
      .read_hold_o      (read_hold_q),
      .wr_open_o        (wr_open),
      .host_open_o      (host_open),
      .write_mode_next_o(write_mode_next),
      .wr_open_next_o   (wr_open_next),
      .wr_counted_next_o(wr_counted_next)
  );

  `SF_ASSERT_NEVER(
      WriteOutsideBatch,
      write_mode_q && col_pick.valid && col_pick.write && !wr_open[col_pick.idx[WrSelWidth-1:0]],
      clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------

  sf_sched_pick #(
      .RdEntries(RdEntries),
      .WrEntries(WrEntries)
  ) u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timing_cfg_i     (timing_cfg_q),
      .page_policy_i    (sched_cfg_i.page_policy),
      .enable_i         (pick_enable),
      .bank_enable_i    (!quiesce_req_i),
      .write_mode_i     (write_mode_q),
      .write_mode_next_i(write_mode_next),
      .read_hold_i      (read_hold_q),
      .host_open_i      (host_open),
      .wr_open_next_i   (wr_open_next),
      .wr_counted_next_i(wr_counted_next),
      .rd_col_ready_i   (rd_col_ready),
      .rd_col_top_i     (rd_col_top),
      .rd_col_over_i    (rd_col_over),
      .rd_row_ready_i   (rd_row_ready),
      .rd_row_top_i     (rd_row_top),
      .rd_row_over_i    (rd_row_over),
      .rd_row_act_i     (rd_row_act),
      .rd_other_hit_i   (rd_other_hit),
      .rd_addr_i        (rd_addr),
      .rd_slot_i        (rd_slot),
      .wr_col_ready_i   (wr_col_ready),
      .wr_col_top_i     (wr_col_top),
      .wr_col_over_i    (wr_col_over),
      .wr_row_ready_i   (wr_row_ready),
      .wr_row_top_i     (wr_row_top),
      .wr_row_over_i    (wr_row_over),
      .wr_row_act_i     (wr_row_act),
      .wr_other_hit_i   (wr_other_hit),
      .wr_addr_i        (wr_addr),
      .wr_slot_i        (wr_slot),
      .fresh_act_i      (fresh_act),
      .fresh_addr_i     (fresh_addr),
      .fresh_idx_i      (fresh_idx),
      .fresh_hit_i      (fresh_hit),
      .fresh_hit_idx_i  (fresh_hit_idx),
      .rank_cmd_i       (rank_cmd),
      .rank_level_i     (rank_level),
      .act_forced_i     (act_forced),
      .col_forced_i     (col_forced),
      .faw_room_i       (faw_room),
      .faw_room_ahead_i (faw_room_ahead),
      .row_side_i       (row_side),
      .col_pick_o       (col_pick),
      .col_slot_o       (col_slot),
      .row_pick_o       (row_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q        <= '0;
      col_qq_valid <= 1'b0;
      row_q        <= '0;
      row_qq_valid <= 1'b0;
      col_cmd_q    <= '0;
    end else begin
      col_q  <= col_pick;
      col_qq_valid <= col_q.valid;
      row_q  <= row_next;
      row_qq_valid <= row_q.valid;

      col_cmd_q.op    <= !col_pick.valid ? COL_NOP : col_pick.write ? COL_WR : COL_RD;
      col_cmd_q.ap    <= col_pick.ap;
      col_cmd_q.addr  <= col_pick.addr;
      col_cmd_q.slot  <= col_slot;
      if (col_pick.write) begin
        col_cmd_q.maint <= col_pick.idx >= SideIdxWidth'(WriteDepth);
        col_cmd_q.entry.write <= 1'b1;
        col_cmd_q.entry.maint <= col_pick.idx >= SideIdxWidth'(WriteDepth);
        col_cmd_q.entry.idx   <= (col_pick.idx >= SideIdxWidth'(WriteDepth))
                               ? EntryIdxWidth'(col_pick.idx - SideIdxWidth'(WriteDepth))
                               : EntryIdxWidth'(col_pick.idx);
      end else begin
        col_cmd_q.maint <= col_pick.idx >= SideIdxWidth'(ReadDepth);
        col_cmd_q.entry.write <= 1'b0;
        col_cmd_q.entry.maint <= col_pick.idx >= SideIdxWidth'(ReadDepth);
        col_cmd_q.entry.idx   <= (col_pick.idx >= SideIdxWidth'(ReadDepth))
                               ? EntryIdxWidth'(col_pick.idx - SideIdxWidth'(ReadDepth))
                               : EntryIdxWidth'(col_pick.idx);
      end
    end
  end

  // Step kind of a maintenance command, from the step's slot
  always_comb begin
    logic [StepIdxWidth-1:0] step;
    col_cmd_o      = col_cmd_q;
    step           = col_cmd_q.slot[StepIdxWidth-1:0];
    col_cmd_o.kind = MNT_SCRUB_PATROL;
    if (col_cmd_q.maint && col_cmd_q.op != COL_NOP) begin
      col_cmd_o.kind = maint_kind[step];
    end
  end
  always_comb begin
    row_cmd_o = row_q.cmd;
    if (!row_q.valid) begin
      row_cmd_o    = '0;
      row_cmd_o.op = ROW_NOP;
    end
  end

  assign row_next = row_side.valid ? row_side : row_pick;

  // ---------------------------------------------------------------------------
  // Write buffer return and idle
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdb_free_valid_o <= 1'b0;
      wdb_free_slot_o  <= '0;
    end else begin
      wdb_free_valid_o <= retire_wr && !wr_retire_i.maint;
      wdb_free_slot_o  <= WdbIdxWidth'(wr_retire_i.idx);
    end
  end

  assign pipe_empty = !col_q.valid && !col_qq_valid && !row_q.valid && !row_qq_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o <= 1'b1;
    end else begin
      idle_o <= !rd_any_valid && !wr_any_valid && !maint_busy && !enq_busy && !host_accept
             && !mnt_accept;
    end
  end

  assign quiesce_ack_o = quiesce_ack_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [WriteDepth-1:0] wr_host_valid;
  assign wr_host_valid = wr_valid[WriteDepth-1:0];

  `SF_ASSERT_NEVER(WriteSlotBusy, enq_wr_valid && wr_host_valid[enq_wr_idx[WrHostSelWidth-1:0]],
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(WriteSlotRange, wr_req_valid_i && int'(wr_req_i.slot) >= int'(WriteDepth),
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(ReadWhileWriteReturned, read_hold_q && col_pick.valid && !col_pick.write, clk_i,
                   rst_ni)
  `SF_COVER(ReadHold, read_hold_q, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(ColCmdKnown, col_cmd_o.op, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(RowCmdKnown, row_cmd_o.op, clk_i, rst_ni)
  `SF_COVER(WriteMode, write_mode_q, clk_i, rst_ni)

  `SF_ASSERT_NEVER(
      RetireLaneMismatch,
      (rd_retire_valid_i && rd_retire_i.write) || (wr_retire_valid_i && !wr_retire_i.write), clk_i,
      rst_ni)

  logic rank_not_held;
  assign rank_not_held = (rd_req_valid_i && 32'(rd_req_i.addr.rank) >= Ranks)
                      || (wr_req_valid_i && 32'(wr_req_i.addr.rank) >= Ranks)
                      || (mnt_req_valid_i && 32'(mnt_req_i.addr.rank) >= Ranks);

  `SF_ASSERT_NEVER(RankNotHeld, rank_not_held, clk_i, rst_ni)

  // The observation points look into the submodules. A submodule laid out on its own is a
  // netlist in the gate-level build, so they are left out there, and the testbench ties them off.
`ifndef SYNTHESIS
`ifndef SF_GATE_LEVEL
  // Observation counters, read by the testbench over its measurement window
  longint obs_mnt_blk_table;
  longint obs_mnt_blk_rd_entry;
  longint obs_mnt_blk_wb_wait;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_mnt_blk_table    <= 0;
      obs_mnt_blk_rd_entry <= 0;
      obs_mnt_blk_wb_wait  <= 0;
    end else begin
      if (mnt_req_valid_i && running_q && !u_maint.free_valid) begin
        obs_mnt_blk_table <= obs_mnt_blk_table + 1;
      end
      if (mnt_req_valid_i && running_q && u_maint.free_valid && !u_maint.rd_free_valid) begin
        obs_mnt_blk_rd_entry <= obs_mnt_blk_rd_entry + 1;
      end
      if (wb_wait_any && !u_maint.wr_free_valid) begin
        obs_mnt_blk_wb_wait <= obs_mnt_blk_wb_wait + 1;
      end
    end
  end

  // Step lifetime by Little's law, printed per window of 4096 cycles with +sched_stats
  localparam int unsigned StatsWindow = 4096;

  bit     stats_on;
  longint stats_cycles;
  longint stats_busy_sum;
  longint stats_steps;
  longint stats_batches;
  int     stats_busy_peak;
  int     stats_rd_peak;
  int     stats_wr_peak;
  longint stats_blk_base   [3];
  bit     stats_write_mode;

  initial stats_on = $test$plusargs("sched_stats");

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      stats_cycles     <= 0;
      stats_busy_sum   <= 0;
      stats_busy_peak  <= 0;
      stats_rd_peak    <= 0;
      stats_wr_peak    <= 0;
      stats_steps      <= 0;
      stats_batches    <= 0;
      stats_write_mode <= 0;
      stats_blk_base   <= '{default: 0};
    end else if (stats_on) begin
      int busy_now;
      int rd_now;
      int wr_now;
      busy_now = $countones(u_maint.busy_q);
      rd_now   = $countones(rd_valid[RdEntries-1:ReadDepth]);
      wr_now   = $countones(wr_valid[WrEntries-1:WriteDepth]);
      stats_rd_peak    <= (rd_now > stats_rd_peak) ? rd_now : stats_rd_peak;
      stats_wr_peak    <= (wr_now > stats_wr_peak) ? wr_now : stats_wr_peak;
      stats_busy_sum   <= stats_busy_sum + longint'(busy_now);
      stats_busy_peak  <= (busy_now > stats_busy_peak) ? busy_now : stats_busy_peak;
      stats_steps      <= stats_steps + longint'(mnt_done_valid_o);
      stats_batches    <= stats_batches + longint'(write_mode_q && !stats_write_mode);
      stats_write_mode <= write_mode_q;
      stats_cycles     <= stats_cycles + 1;
      if (stats_cycles == longint'(StatsWindow) - 1) begin
        if (stats_steps != 0) begin
          $display(
              "%m: %0d steps in %0d cycles, mean %0.1f in flight (peak %0d), lifetime %0.1f cycles, %0d write batches, peak maintenance entries %0d read %0d write, blocked cycles %0d table %0d read entry %0d write-back wait",
              stats_steps, StatsWindow, real'(stats_busy_sum) / real'(StatsWindow),
              stats_busy_peak, real'(stats_busy_sum) / real'(stats_steps), stats_batches,
              stats_rd_peak, stats_wr_peak, obs_mnt_blk_table - stats_blk_base[0],
              obs_mnt_blk_rd_entry - stats_blk_base[1], obs_mnt_blk_wb_wait - stats_blk_base[2]);
        end
        stats_blk_base[0] <= obs_mnt_blk_table;
        stats_blk_base[1] <= obs_mnt_blk_rd_entry;
        stats_blk_base[2] <= obs_mnt_blk_wb_wait;
        stats_cycles      <= 0;
        stats_busy_sum    <= 0;
        stats_busy_peak   <= 0;
        stats_rd_peak     <= 0;
        stats_wr_peak     <= 0;
        stats_steps       <= 0;
        stats_batches     <= 0;
      end
    end
  end

  // Observation points of the read side, summed by the testbenches over their measured windows.
  // Each cycle falls in exactly one obs_act_* class, judged on the bank and rank state that the
  // stage-1 candidates of this cycle's pick were qualified with. A bank is wanted when a pending
  // read waits for it while it is closed, and a wanted bank whose one remaining block is a single
  // spacing puts the slot on that spacing.
  /* verilator lint_off UNUSEDSIGNAL */
  int obs_rd_pending;
  int obs_rd_row_ready;
  int obs_rd_col_ready;
  bit obs_act_sent;
  bit obs_act_row_other;
  bit obs_act_no_request;
  bit obs_act_faw;
  bit obs_act_ready;
  bit obs_act_rrd;
  bit obs_act_bank;
  bit obs_act_refresh;
  bit obs_act_mixed;

  bit obs_wanted_q;
  bit obs_faw_q;
  bit obs_ready_q;
  bit obs_rrd_q;
  bit obs_bank_q;
  bit obs_refresh_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk_i) begin
    bit [NumFlatBanks-1:0] wanted;
    bit ready;
    bit rrd;
    bit bank;
    bit refresh;
    bit faw;
    wanted = '0;
    for (int unsigned e = 0; e < NumRdEntries; e++) begin
      if (u_sides.rd_pend[e] && !bank_open[flat_bank(rd_addr[e])])
        wanted[flat_bank(rd_addr[e])] = 1'b1;
    end
    ready   = 1'b0;
    rrd     = 1'b0;
    bank    = 1'b0;
    refresh = 1'b0;
    faw     = wanted != '0;
    for (int unsigned b = 0; b < Ranks * MaxBankGroups * MaxBanks; b++) begin
      int unsigned r;
      int unsigned rg;
      int unsigned g;
      logic [BankWidth-1:0] k;
      bit refresh_blk;
      bit bank_blk;
      bit rrd_blk;
      if (!wanted[b]) continue;
      r = b >> (BgWidth + BankWidth);
      rg = b >> BankWidth;
      g = rg % MaxBankGroups;
      k = BankWidth'(b % MaxBanks);
      refresh_blk = !rank_active[r] || u_bank.any_rank_q[r] > cnt_t'(1) || blk_act_rank[r]
                 || blk_act_sb[r][k] || act_block[r][g][k];
      bank_blk = u_bank.ap_pending_q[b] || u_bank.act_cnt_q[b] > cnt_t'(1);
      rrd_blk = u_bank.act_bg_q[rg] > cnt_t'(1) || u_bank.act_rank_q[r] > cnt_t'(1);
      if (faw_room[r] != '0) faw = 1'b0;
      if (faw_room[r] == '0) continue;
      ready |= !refresh_blk && !bank_blk && !rrd_blk;
      rrd |= !refresh_blk && !bank_blk && rrd_blk;
      bank |= !refresh_blk && bank_blk && !rrd_blk;
      refresh |= refresh_blk && !bank_blk && !rrd_blk;
    end
    if (!rst_ni) begin
      obs_wanted_q  <= 1'b0;
      obs_faw_q     <= 1'b0;
      obs_ready_q   <= 1'b0;
      obs_rrd_q     <= 1'b0;
      obs_bank_q    <= 1'b0;
      obs_refresh_q <= 1'b0;
    end else begin
      obs_wanted_q  <= wanted != '0;
      obs_faw_q     <= faw;
      obs_ready_q   <= ready;
      obs_rrd_q     <= rrd;
      obs_bank_q    <= bank;
      obs_refresh_q <= refresh;
    end
  end

  always_comb begin
    bit other;
    obs_rd_pending = int'(rd_pend_count);
    obs_rd_row_ready = $countones(rd_row_ready);
    obs_rd_col_ready = $countones(rd_col_ready);
    obs_act_sent = row_next.valid && row_next.cmd.op == ROW_ACT && !row_next.from_write;
    other = !obs_act_sent && row_next.valid;
    obs_act_row_other = other;
    obs_act_no_request = !obs_act_sent && !other && !obs_wanted_q;
    obs_act_faw = !obs_act_sent && !other && obs_wanted_q && obs_faw_q;
    obs_act_ready = !obs_act_sent && !other && obs_wanted_q && !obs_faw_q && obs_ready_q;
    obs_act_rrd        = !obs_act_sent && !other && obs_wanted_q && !obs_faw_q && !obs_ready_q && obs_rrd_q;
    obs_act_bank       = !obs_act_sent && !other && obs_wanted_q && !obs_faw_q && !obs_ready_q && !obs_rrd_q
                      && obs_bank_q;
    obs_act_refresh    = !obs_act_sent && !other && obs_wanted_q && !obs_faw_q && !obs_ready_q && !obs_rrd_q
                      && !obs_bank_q && obs_refresh_q;
    obs_act_mixed      = !obs_act_sent && !other && obs_wanted_q && !obs_faw_q && !obs_ready_q && !obs_rrd_q
                      && !obs_bank_q && !obs_refresh_q;
  end
`endif
`endif

  logic unused;
  assign unused = ^{mdb_wr_slot_i, mdb_rd_slot_i, rd_retire_i.write, wr_retire_i.write, rd_valid[RdEntries-1:ReadDepth],
                    wr_valid[WrEntries-1:WriteDepth], rd_req_i.port, wr_req_i.port};

endmodule
