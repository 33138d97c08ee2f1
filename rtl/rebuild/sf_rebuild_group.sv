// Rebuild walk of one group.
// Steps are admitted in walk order by a token bucket that earns SHARE tokens per cycle and spends
// 256 per step, so a step (two data-bus cycles) is admitted every 256 / SHARE cycles. Admitted
// lines sit in an in-order window of 256, indexed by the low bits of their line number, and the
// watermark passes the oldest line as soon as its step has completed, one line per cycle.
`include "sf_assert.svh"

module sf_rebuild_group
  import sf_pkg::*;
#(
    parameter  int unsigned StepDepth       = MaintDepth,
    parameter  int unsigned WindowDepth     = 256,
    localparam int unsigned WindowSlotWidth = $clog2(WindowDepth),
    localparam int unsigned CountWidth      = $clog2(WindowDepth + 1),
    localparam int unsigned TokenWidth      = $clog2(StepDepth * 256 + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input pop_cfg_t pop_cfg_i,
    input logic [6:0] share_i,

    // Control from the walk sequencer
    input logic restart_i,
    input logic run_i,
    input logic freeze_i,

    // Steps to the maintenance port
    output logic     step_valid_o,
    output mnt_req_t step_o,
    input  logic     step_ready_i,

    // Completions of walk steps
    input logic       done_valid_i,
    input dram_addr_t done_addr_i,

    output walk_pos_t        watermark_o,
    output logic             finished_o,
    output logic             drained_o,
    output logic      [31:0] position_o
);

  // A line stays in the window from its step's issue until the watermark passes it, which adds
  // the wait behind the slowest step of its write batch. At SHARE 64 about 150 of the 256 lines
  // are in use. The bucket is capped at the cost of as many steps as the scheduler's step table
  // holds (StepDepth), so a walk held back by full maintenance entries can refill the table.
  localparam logic [TokenWidth-1:0] StepCost = TokenWidth'(256);
  localparam logic [TokenWidth-1:0] TokenCap = TokenWidth'(StepDepth * 256);
  localparam logic [6:0] MaxShare = 7'd64;

  // Populated bits of a walk position
  walk_pos_t used;

  assign used = walk_used(pop_cfg_i);

  // Window slot of a line: the low bits of its line number within the walk
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WindowSlotWidth-1:0] pos_slot(input walk_pos_t pos);
    logic [WindowSlotWidth+ColWidth-1:0] row_col;
    logic [WindowSlotWidth+ColWidth-1:0] number;
    row_col = {pos.row[WindowSlotWidth-1:0], pos.col};
    number  = (row_col << (3'(pop_cfg_i.bank_log2) + 3'(pop_cfg_i.bg_log2)))
            | ((WindowSlotWidth + ColWidth)'(pos.bank) << pop_cfg_i.bg_log2)
            | (WindowSlotWidth + ColWidth)'(pos.bg);
    return number[WindowSlotWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue side
  walk_pos_t                       issue_pos_q;
  logic                            issue_end_q;
  logic      [WindowSlotWidth-1:0] tail_q;
  logic      [     CountWidth-1:0] count_q;
  logic      [     TokenWidth-1:0] tokens_q;

  // Watermark side
  walk_pos_t                       mark_pos_q;
  logic                            finished_q;
  logic      [WindowSlotWidth-1:0] head_q;
  logic      [    WindowDepth-1:0] pending_q;
  logic      [    WindowDepth-1:0] done_q;

  logic      [     CountWidth-1:0] flight_q;
  logic                            admit;
  logic                            advance;
  logic                            window_full;
  logic                            tokens_short;
  logic      [WindowSlotWidth-1:0] done_slot;
  logic                            done_take;
  logic      [                6:0] share;
  logic      [       TokenWidth:0] token_sum;

  assign share = (share_i > MaxShare) ? MaxShare : share_i;

  assign window_full = count_q == CountWidth'(WindowDepth);
  assign tokens_short = tokens_q < StepCost;
  assign step_valid_o = run_i && !freeze_i && !issue_end_q && !window_full && !tokens_short
                     && share != '0;
  assign step_o.addr.rank = issue_pos_q.rank;
  assign step_o.addr.bg = issue_pos_q.bg;
  assign step_o.addr.bank = issue_pos_q.bank;
  assign step_o.addr.row = issue_pos_q.row;
  assign step_o.addr.col = issue_pos_q.col;
  assign step_o.kind = MNT_REBUILD;
  assign admit = step_valid_o && step_ready_i;

  assign done_slot = pos_slot(walk_pos(done_addr_i));
  assign done_take = done_valid_i && !freeze_i;
  assign advance = !freeze_i && !finished_q && pending_q[head_q] && done_q[head_q];

  // Token bucket
  always_comb begin
    token_sum = {1'b0, tokens_q} + (TokenWidth + 1)'(share);
    if (token_sum > {1'b0, TokenCap}) begin
      token_sum = {1'b0, TokenCap};
    end
    if (admit) begin
      token_sum = token_sum - {1'b0, StepCost};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pos_q <= '0;
      issue_end_q <= 1'b0;
      tail_q      <= '0;
      tokens_q    <= '0;
    end else if (restart_i) begin
      issue_pos_q <= '0;
      issue_end_q <= 1'b0;
      tail_q      <= '0;
      tokens_q    <= '0;
    end else begin
      if (run_i && !freeze_i) begin
        tokens_q <= token_sum[TokenWidth-1:0];
      end
      if (admit) begin
        issue_pos_q <= walk_next(issue_pos_q, used);
        issue_end_q <= walk_last(issue_pos_q, used);
        tail_q      <= tail_q + 1'b1;
      end
    end
  end

  // Steps in flight, counted through restarts so that a new rebuild waits for the old steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + CountWidth'(admit) - CountWidth'(done_valid_i);
    end
  end

  assign drained_o = flight_q == '0;

  // In-order window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_pos_q <= '0;
      finished_q <= 1'b0;
      head_q     <= '0;
      count_q    <= '0;
      pending_q  <= '0;
      done_q     <= '0;
    end else if (restart_i) begin
      mark_pos_q <= '0;
      finished_q <= 1'b0;
      head_q     <= '0;
      count_q    <= '0;
      pending_q  <= '0;
      done_q     <= '0;
    end else begin
      count_q <= count_q + CountWidth'(admit) - CountWidth'(advance);

      if (admit) begin
        pending_q[tail_q] <= 1'b1;
      end

      if (done_take) begin
        done_q[done_slot] <= 1'b1;
      end

      if (advance) begin
        pending_q[head_q] <= 1'b0;
        done_q[head_q]    <= 1'b0;
        head_q            <= head_q + 1'b1;
        mark_pos_q        <= walk_next(mark_pos_q, used);
        finished_q        <= walk_last(mark_pos_q, used);
      end
    end
  end

  assign watermark_o = mark_pos_q;
  assign finished_o  = finished_q;
  assign position_o  = finished_q ? '1 : mark_pos_q;

`ifndef SYNTHESIS
  // Observation counters
  logic line_ready;

  // A cycle with a line to send counts once, as a started step or under one blocked cause
  assign line_ready = run_i && !freeze_i && !issue_end_q && share != '0;

  longint obs_walk_cycles;
  longint obs_walk_steps;
  longint obs_blk_tokens;
  longint obs_blk_window;
  longint obs_blk_sched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_walk_cycles <= 0;
      obs_walk_steps  <= 0;
      obs_blk_tokens  <= 0;
      obs_blk_window  <= 0;
      obs_blk_sched   <= 0;
    end else begin
      obs_walk_cycles <= obs_walk_cycles + longint'(run_i && !freeze_i);
      obs_walk_steps  <= obs_walk_steps + longint'(admit);
      obs_blk_tokens  <= obs_blk_tokens + longint'(line_ready && tokens_short);
      obs_blk_window  <= obs_blk_window + longint'(line_ready && !tokens_short && window_full);
      obs_blk_sched   <= obs_blk_sched + longint'(step_valid_o && !step_ready_i);
    end
  end
`endif

  // Window invariants
  `SF_ASSERT_NEVER(IssueSlotBusy, admit && pending_q[tail_q], clk_i, rst_ni)
  `SF_ASSERT_NEVER(IssueSlotMismatch, admit && pos_slot(issue_pos_q) != tail_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(DoneNotPending, done_take && !pending_q[done_slot], clk_i, rst_ni)
  `SF_ASSERT_NEVER(DoneTwice, done_take && done_q[done_slot], clk_i, rst_ni)
  `SF_ASSERT_NEVER(FlightUnderflow, done_valid_i && !admit && flight_q == '0, clk_i, rst_ni)
  `SF_ASSERT_NEVER(RestartInFlight, restart_i && flight_q != '0, clk_i, rst_ni)
  `SF_ASSERT_NEVER(WindowOverflow, count_q > CountWidth'(WindowDepth), clk_i, rst_ni)
  `SF_ASSERT_NEVER(CountMismatch, int'(count_q) != $countones(pending_q), clk_i, rst_ni)
  `SF_ASSERT_NEVER(HeadSlotMismatch, count_q != '0 && pos_slot(mark_pos_q) != head_q, clk_i, rst_ni)
  `SF_ASSERT(WatermarkMonotonic, !restart_i && !finished_q |=> finished_q || mark_pos_q >= $past
                                 (mark_pos_q), clk_i, rst_ni)
  `SF_ASSERT(WatermarkFrozen, freeze_i && !restart_i |=> $stable(mark_pos_q), clk_i, rst_ni)
  `SF_ASSERT(
      StepHeld,
      step_valid_o && !step_ready_i && !restart_i |=> !run_i || freeze_i || share == '0 || (step_valid_o && $stable
      (step_o)), clk_i, rst_ni)
  `SF_COVER(WindowFull, window_full, clk_i, rst_ni)
  `SF_COVER(StepWaitsForPort, step_valid_o && !step_ready_i, clk_i, rst_ni)

endmodule
