// Alert retry controller of the issue stage.
// An alert freezes retirement at once, stops picks and drops whatever the scheduler still presents.
// We then wait until every alert for the window and every read burst of it has arrived, let the
// aligner deliver the retired reads, flush it, sweep the replay buffer back to its sources, close
// the banks of every awake rank with PREab as the bank timers allow and resume. Both groups see the
// same alerts, so they retry in step.
`include "sf_assert.svh"

module sf_issue_retry
  import sf_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input phy_cfg_t                   phy_cfg_i,
    input logic     [NumChannels-1:0] alert_i,
    input logic     [NumChannels-1:0] killed_i,

    // Row commands going to the PHY in the next cycle, for rank state
    input phy_row_t row_issue_i,

    // Sequence
    output logic                    accept_o,
    output logic                    freeze_o,
    input  logic                    align_retired_i,
    output logic                    flush_o,
    output logic                    sweep_start_o,
    input  logic                    sweep_busy_i,
    input  logic                    inj_conflict_i,
    input  logic     [MaxRanks-1:0] close_ok_i,
    output logic                    close_valid_o,
    output phy_row_t                close_cmd_o,
    output logic                    pick_stop_o,
    output logic                    banks_closed_o,
    output logic                    busy_o,

    // Events for the RAS unit
    output logic [NumChannels-1:0] alert_retry_o,
    output logic [NumChannels-1:0] alert_stuck_o
);

  typedef enum logic [2:0] {
    StRun,
    StDrain,
    StDeliver,
    StFlush,
    StSweep,
    StClose
  } state_e;

  localparam int unsigned WaitWidth = 7;
  localparam int unsigned RankIdxWidth = $clog2(MaxRanks);
  localparam int unsigned CountWidth = 4;

  // Only the rank of a row command matters here, and write timing is not ours
  logic unused_fields;
  assign unused_fields = ^{phy_cfg_i.wrdata_lat, phy_cfg_i.ca_window, row_issue_i.bg, row_issue_i.bank,
                          row_issue_i.row};

  state_e                    state_q;
  state_e                    state_d;
  logic   [   WaitWidth-1:0] wait_q;
  logic   [   WaitWidth-1:0] wait_d;
  logic   [RankIdxWidth-1:0] rank_q;
  logic   [RankIdxWidth-1:0] rank_d;
  logic   [ NumChannels-1:0] live_alert;
  logic                      start;
  logic                      retry_done;
  logic   [   WaitWidth-1:0] drain_cycles;

  // A channel at its retry limit is masked here while the RAS unit kills it
  assign live_alert = alert_i & ~killed_i & ~alert_stuck_o;
  assign start      = (state_q == StRun) && |live_alert;
  assign retry_done = (state_q == StClose) && (state_d == StRun);

  // Every alert and every read burst of the window is in by then
  always_comb begin
    if (phy_cfg_i.alert_window > phy_cfg_i.rd_lat_max) begin
      drain_cycles = WaitWidth'(phy_cfg_i.alert_window) + 7'd2;
    end else begin
      drain_cycles = WaitWidth'(phy_cfg_i.rd_lat_max) + 7'd2;
    end
  end

  // Rank state from the issued row commands
  logic [MaxRanks-1:0] rank_open_q;
  logic [MaxRanks-1:0] rank_asleep_q;
  logic                close_rank;

  assign close_rank = rank_open_q[rank_q] && !rank_asleep_q[rank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_open_q   <= '0;
      rank_asleep_q <= '0;
    end else begin
      if (row_issue_i.op == ROW_ACT) begin
        rank_open_q[row_issue_i.rank] <= 1'b1;
      end else if (row_issue_i.op inside {ROW_PREAB, ROW_REFAB, ROW_RFMAB, ROW_PDE, ROW_SRE}) begin
        // These all need every bank closed, so the rank has nothing left open. A rank whose PDX
        // or SRX some DIMMs dropped therefore gets no recovery PREab while they still sleep.
        rank_open_q[row_issue_i.rank] <= 1'b0;
      end
      if (row_issue_i.op inside {ROW_PDE, ROW_SRE}) begin
        rank_asleep_q[row_issue_i.rank] <= 1'b1;
      end else if (row_issue_i.op inside {ROW_PDX, ROW_SRX}) begin
        rank_asleep_q[row_issue_i.rank] <= 1'b0;
      end
      if (close_valid_o) begin
        rank_open_q[rank_q] <= 1'b0;
      end
    end
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    wait_d  = wait_q;
    rank_d  = rank_q;

    case (state_q)
      StRun: begin
        if (start) begin
          state_d = StDrain;
          wait_d  = drain_cycles;
        end
      end
      StDrain: begin
        wait_d = wait_q - 1'b1;
        if (wait_q == '0) begin
          state_d = StDeliver;
        end
      end
      StDeliver: begin
        if (!align_retired_i) begin
          state_d = StFlush;
        end
      end
      StFlush: begin
        state_d = StSweep;
      end
      StSweep: begin
        if (!sweep_busy_i) begin
          state_d = StClose;
          rank_d  = '0;
        end
      end
      StClose: begin
        // A rank to close waits for its bank timers, the others are passed at once
        if (!close_rank || close_ok_i[rank_q]) begin
          rank_d = rank_q + 1'b1;
          if (rank_q == RankIdxWidth'(MaxRanks - 1)) begin
            state_d = StRun;
          end
        end
      end
      default: state_d = StRun;
    endcase
  end

  // Retries in a row per channel, counted for alerts still high when a retry ends
  logic [NumChannels-1:0][CountWidth-1:0] count_q;
  logic [NumChannels-1:0]                 retry_q;
  logic                                   banks_closed_q;
  logic                                   pick_stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StRun;
      wait_q         <= '0;
      rank_q         <= '0;
      count_q        <= '0;
      retry_q        <= '0;
      banks_closed_q <= 1'b0;
      pick_stop_q    <= 1'b0;
    end else begin
      state_q        <= state_d;
      wait_q         <= wait_d;
      rank_q         <= rank_d;
      retry_q        <= start ? live_alert : '0;
      banks_closed_q <= retry_done;
      pick_stop_q    <= (state_d != StRun) || inj_conflict_i;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (killed_i[c]) begin
          count_q[c] <= '0;
        end else if (retry_done) begin
          if (!alert_i[c]) begin
            count_q[c] <= '0;
          end else if (count_q[c] != '1) begin
            count_q[c] <= count_q[c] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      alert_stuck_o[c] = !killed_i[c] && (count_q[c] != '0)
                         && (count_q[c] >= phy_cfg_i.retry_limit);
    end
  end

  // Outputs
  assign accept_o      = (state_q == StRun) && !start;
  assign freeze_o      = !accept_o;
  assign flush_o       = (state_q == StFlush);
  assign sweep_start_o = (state_q == StFlush);
  assign close_valid_o = (state_q == StClose) && close_rank && close_ok_i[rank_q];

  always_comb begin
    close_cmd_o      = '0;
    close_cmd_o.op   = ROW_PREAB;
    close_cmd_o.rank = rank_q;
  end

  assign pick_stop_o    = pick_stop_q;
  assign banks_closed_o = banks_closed_q;
  assign busy_o         = (state_q != StRun);
  assign alert_retry_o  = retry_q;

  `SF_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(SweepOutsideRetry, sweep_busy_i && (state_q == StRun), clk_i, rst_ni)
  `SF_ASSERT(RetryReported, start |=> (alert_retry_o != '0), clk_i, rst_ni)
  `SF_COVER(RetryStarted, start, clk_i, rst_ni)
  `SF_COVER(AlertDuringDrain, (state_q == StDrain) && |live_alert, clk_i, rst_ni)
  `SF_COVER(RankClosed, close_valid_o, clk_i, rst_ni)
  `SF_COVER(ChannelStuck, |alert_stuck_o, clk_i, rst_ni)

endmodule
