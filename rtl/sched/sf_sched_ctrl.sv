// Rank and power control of one group. It collects which ranks have work, runs the rank
// controller and the rebuild join refresh, puts the power gate's command or a join REFab into
// the row slot beside the pick, and decides when the pick may run and when a quiesce is done.
`include "sf_assert.svh"

module sf_sched_ctrl
  import sf_pkg::*;
  import sf_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input pop_cfg_t   pop_cfg_i,
    input sched_cfg_t sched_cfg_i,
    input logic       enable_i,
    input logic       running_i,

    // Refresh demand and self-refresh state
    input  refresh_req_t [MaxRanks-1:0] refresh_req_i,
    output logic         [MaxRanks-1:0] rank_self_refresh_o,

    // Ranks with queued or arriving work
    input logic [MaxRanks-1:0] queue_rank_busy_i,
    input logic [MaxRanks-1:0] enq_rank_busy_i,

    // Bank summaries
    input logic [MaxRanks-1:0]               all_closed_i,
    input logic [MaxRanks-1:0]               all_act_ok_i,
    input logic [MaxRanks-1:0]               preab_ok_i,
    input logic [MaxRanks-1:0][MaxBanks-1:0] sb_closed_i,
    input logic [MaxRanks-1:0][MaxBanks-1:0] sb_act_ok_i,
    input logic [MaxRanks-1:0][MaxBanks-1:0] sb_pre_ok_i,
    input logic [MaxRanks-1:0]               any_ok_i,
    input logic [MaxRanks-1:0]               ref_ok_i,
    input logic [MaxRanks-1:0]               exit_ok_i,

    // Picks of this cycle and the registered picks
    input logic      col_pick_valid_i,
    input logic      row_pick_valid_i,
    input col_pick_t col_q_i,
    input row_pick_t row_q_i,
    input logic      pipe_empty_i,

    // Rank-level commands for the pick, and the blocks they put on the banks
    output phy_row_t    [MaxRanks-1:0]               rank_cmd_o,
    output rank_level_e [MaxRanks-1:0]               rank_level_o,
    output logic        [MaxRanks-1:0]               blk_act_rank_o,
    output logic        [MaxRanks-1:0][MaxBanks-1:0] blk_act_sb_o,
    output logic        [MaxRanks-1:0]               blk_cas_rank_o,
    output logic        [MaxRanks-1:0][MaxBanks-1:0] blk_cas_sb_o,
    output logic        [MaxRanks-1:0]               rank_active_o,

    // Power-state commands, sent by the issue stage's power gate
    output phy_row_t power_want_o,
    input  logic     power_send_i,
    input  phy_row_t power_cmd_i,

    // Row command sent beside the pick
    output row_pick_t row_side_o,

    // Retry stop and recovery close from the issue stage
    input  logic pick_stop_i,
    input  logic banks_closed_i,
    input  logic requeue_i,
    output logic pick_enable_o,

    // Quiesce for a timing-set commit or a rebuild join
    input  logic quiesce_req_i,
    output logic quiesce_ack_o,
    input  logic issued_i,
    input  logic retire_i,

    // Rebuild join: wake every rank, then one REFab per rank while quiesced
    input  logic join_i,
    input  logic join_refresh_i,
    output logic join_refresh_done_o,
    output logic join_refresh_issue_o
);

  // ---------------------------------------------------------------------------
  // Ranks
  // ---------------------------------------------------------------------------

  logic [MaxRanks-1:0] present_ranks;
  logic [MaxRanks-1:0] rank_busy;

  always_comb begin
    rank_busy = queue_rank_busy_i | enq_rank_busy_i;
    if (join_i) begin
      rank_busy = rank_busy | present_ranks;
    end
  end

  sf_sched_rank u_rank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pop_cfg_i     (pop_cfg_i),
      .sched_cfg_i   (sched_cfg_i),
      .enable_i      (enable_i),
      .refresh_req_i (refresh_req_i),
      .quiesce_i     (quiesce_req_i),
      .rank_busy_i   (rank_busy),
      .all_closed_i  (all_closed_i),
      .all_act_ok_i  (all_act_ok_i),
      .preab_ok_i    (preab_ok_i),
      .sb_closed_i   (sb_closed_i),
      .sb_act_ok_i   (sb_act_ok_i),
      .sb_pre_ok_i   (sb_pre_ok_i),
      .any_ok_i      (any_ok_i),
      .ref_ok_i      (ref_ok_i),
      .exit_ok_i     (exit_ok_i),
      .col_pick_i    (col_q_i),
      .row_pick_i    (row_q_i),
      .rank_cmd_o    (rank_cmd_o),
      .rank_level_o  (rank_level_o),
      .power_cmd_o   (power_want_o),
      .blk_act_rank_o(blk_act_rank_o),
      .blk_act_sb_o  (blk_act_sb_o),
      .blk_cas_rank_o(blk_cas_rank_o),
      .blk_cas_sb_o  (blk_cas_sb_o),
      .rank_active_o (rank_active_o),
      .self_refresh_o(rank_self_refresh_o)
  );

  // ---------------------------------------------------------------------------
  // Pick enable and quiesce
  // ---------------------------------------------------------------------------

  logic [1:0] stall_q;
  logic       quiesce_ack_q;
  logic       join_awake;

  // Skip two cycles after a retry event. Stage 1 sees the closed banks and the returned entries
  // in the first, and level 1 passes them on in the second. A column winner that level 1
  // registered before the recovery close could otherwise go to a closed bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '1;
    end else begin
      stall_q <= {stall_q[0], pick_stop_i || banks_closed_i || requeue_i};
    end
  end

  assign pick_enable_o = running_i && !pick_stop_i && stall_q == '0 && !quiesce_ack_q;

  // Row commands in flight. The queue entries cover the column commands until they retire, but
  // nothing holds a PRE, REF or RFM, so we wait until the last row command is past the latest
  // retirement that any legal CA_WINDOW (2 to 32) gives it. A retry freezes retirement, and the
  // wait for the end of the pick stop covers that, because the retry returns every command still
  // held before it lets the picks go.
  localparam int unsigned CaWindowMax = 32;
  localparam int unsigned RowWaitWidth = $clog2(CaWindowMax + 2);

  logic [RowWaitWidth-1:0] row_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wait_q <= '0;
    end else if (row_q_i.valid) begin
      row_wait_q <= RowWaitWidth'(CaWindowMax + 1);
    end else if (row_wait_q != '0) begin
      row_wait_q <= row_wait_q - 1'b1;
    end
  end

  logic quiesce_done;

  assign quiesce_done = &all_closed_i && pipe_empty_i && !issued_i && !retire_i
                     && !col_pick_valid_i && !row_pick_valid_i && row_wait_q == '0
                     && !pick_stop_i && stall_q == '0 && (!join_i || join_awake);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_ack_q <= 1'b0;
    end else begin
      quiesce_ack_q <= quiesce_req_i && (quiesce_ack_q || quiesce_done);
    end
  end

  assign quiesce_ack_o = quiesce_ack_q;

  // ---------------------------------------------------------------------------
  // Rebuild join refresh
  // ---------------------------------------------------------------------------

  logic                 join_send;
  logic                 join_sent;
  logic [RankWidth-1:0] join_rank;

  sf_sched_join u_join (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pop_cfg_i      (pop_cfg_i),
      .join_refresh_i (join_refresh_i),
      .quiesced_i     (quiesce_ack_q),
      .send_ok_i      (!pick_stop_i && stall_q == '0),
      .row_valid_i    (row_q_i.valid),
      .self_refresh_i (rank_self_refresh_o),
      .rank_active_i  (rank_active_o),
      .all_closed_i   (all_closed_i),
      .all_act_ok_i   (all_act_ok_i),
      .any_ok_i       (any_ok_i),
      .ref_ok_i       (ref_ok_i),
      .present_ranks_o(present_ranks),
      .awake_o        (join_awake),
      .send_o         (join_send),
      .send_rank_o    (join_rank),
      .sent_o         (join_sent),
      .refresh_issue_o(join_refresh_issue_o),
      .refresh_done_o (join_refresh_done_o)
  );

  // The power-state command and the join REFab never meet a pick in the row slot
  always_comb begin
    row_side_o = '0;
    if (join_send) begin
      row_side_o.valid    = 1'b1;
      row_side_o.cmd.op   = ROW_REFAB;
      row_side_o.cmd.rank = join_rank;
    end
    if (power_send_i) begin
      row_side_o       = '0;
      row_side_o.valid = 1'b1;
      row_side_o.cmd   = power_cmd_i;
    end
  end

  `SF_ASSERT_NEVER(JoinRefreshBesidePick, join_send && (row_pick_valid_i || col_pick_valid_i),
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(JoinRefreshWithoutJoin, join_refresh_i && !join_i, clk_i, rst_ni)
  `SF_ASSERT_NEVER(PowerSendBesidePick,
                   power_send_i && (row_pick_valid_i || col_pick_valid_i || join_send), clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(PickWhileStopped, pick_stop_i && (col_pick_valid_i || row_pick_valid_i), clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(PickWhileAcked,
                   quiesce_ack_q && (col_q_i.valid || (row_q_i.valid && !join_sent)), clk_i, rst_ni)
  `SF_ASSERT_NEVER(EntryBeforeEnable,
                   !enable_i && row_q_i.valid && row_q_i.cmd.op inside {ROW_PDE, ROW_SRE}, clk_i,
                   rst_ni)
  `SF_COVER(QuiesceAck, quiesce_ack_q, clk_i, rst_ni)
  `SF_COVER(QuiesceWaitsForRows,
            quiesce_req_i && !quiesce_ack_q && row_wait_q != '0 && &all_closed_i && !issued_i,
            clk_i, rst_ni)

  // A row command that reached the PHY in cycle t retires by t + CA_WINDOW unless a retry
  // returns it, so the acknowledge may rise only past that point and never out of a retry
`ifndef SYNTHESIS
  int unsigned since_row;
  logic        ack_prev;
  logic        stop_prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_row <= CaWindowMax + 2;
      ack_prev  <= 1'b0;
      stop_prev <= 1'b1;
    end else begin
      if (row_q_i.valid) begin
        since_row <= 0;
      end else if (since_row < CaWindowMax + 2) begin
        since_row <= since_row + 1;
      end
      ack_prev  <= quiesce_ack_q;
      stop_prev <= pick_stop_i || banks_closed_i || requeue_i;
    end
  end

  `SF_ASSERT_NEVER(AckWithRowUnretired, quiesce_ack_q && !ack_prev && since_row <= CaWindowMax,
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(AckOutOfRetry, quiesce_ack_q && !ack_prev && stop_prev, clk_i, rst_ni)
`endif

endmodule
