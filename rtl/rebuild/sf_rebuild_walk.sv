// Rebuild sequencer and the walks of both groups.
// A start on a killed channel isolates it and plays the init list to it alone. The join then
// quiesces both groups, puts the channel back in service as REBUILDING and has each scheduler
// refresh every rank, after which each group walks its lines behind its own watermark. When both
// walks have passed their last line the channel is HEALTHY; a kill of any channel stops the walk.
// The join is the cycle in which both groups acknowledge the quiesce. A kill of the channel before
// it is REBUILDING counts as before the join; a kill of another channel from the join on lets the
// join and its refreshes complete and stops the walk after them.
`include "sf_assert.svh"

module sf_rebuild_walk
  import sf_pkg::*;
#(
    parameter int unsigned StepDepth   = MaintDepth,
    parameter int unsigned WindowDepth = 256
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           enable_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input rebuild_cfg_t                   rebuild_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pop_cfg_t                       pop_cfg_i,
    input chan_state_e  [NumChannels-1:0] chan_state_i,

    // Init-list player
    output logic player_start_o,
    output logic player_stop_o,
    output logic player_isolate_o,
    output logic [2:0] chan_o,
    input logic player_busy_i,

    // Join through the register block's quiesce and the schedulers' refresh
    output logic                 join_req_o,
    input  logic                 join_ack_i,
    output logic                 join_refresh_o,
    input  logic [NumGroups-1:0] join_refresh_done_i,

    // Channel state changes
    output logic              set_valid_o,
    output logic        [2:0] set_chan_o,
    output chan_state_e       set_state_o,

    // Watermark per group
    output logic      [NumGroups-1:0] active_o,
    output walk_pos_t [NumGroups-1:0] watermark_o,

    // Walk steps through the maintenance port
    output logic      [NumGroups-1:0] step_valid_o,
    output mnt_req_t  [NumGroups-1:0] step_o,
    input  logic      [NumGroups-1:0] step_ready_i,
    input  logic      [NumGroups-1:0] step_done_valid_i,
    input  mnt_done_t [NumGroups-1:0] step_done_i,

    output logic                               busy_o,
    output logic                               done_o,
    output logic         [NumGroups-1:0][31:0] position_o,
    output rebuild_end_t                       end_o
);

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseIsolate,
    PhasePlay,
    PhaseQuiesce,
    PhaseRejoin,
    PhaseRefresh,
    PhaseWalk,
    PhaseStopped
  } phase_e;

  phase_e                         phase_q;
  phase_e                         phase_d;
  logic         [            2:0] chan_q;
  logic                           done_q;
  logic                           done_d;
  logic                           set_valid_d;
  chan_state_e                    set_state_d;
  rebuild_end_t                   end_d;
  logic                           play_wait_q;
  logic                           restart;
  logic                           walking;
  logic         [  NumGroups-1:0] finished;
  logic         [  NumGroups-1:0] drained;
  logic         [NumChannels-1:0] killed;
  logic         [NumChannels-1:0] healthy;
  logic                           other_killed;
  logic                           own_lost;
  logic                           stop_before_join;
  logic                           stop_after_join;
  logic                           start_ok;
  chan_state_e                    own_state;

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      killed[c]  = chan_state_i[c] == CH_KILLED;
      healthy[c] = chan_state_i[c] == CH_HEALTHY;
    end
  end

  assign own_state    = chan_state_i[chan_q];
  assign other_killed = |(killed & ~(NumChannels'(1'b1) << chan_q));

  // Start conditions
  always_comb begin
    logic [NumChannels-1:0] others;
    others = ~(NumChannels'(1'b1) << rebuild_cfg_i.rebuild_chan);
    start_ok = rebuild_cfg_i.rebuild_start && rebuild_cfg_i.rebuild_chan < 3'(NumChannels)
            && chan_state_i[rebuild_cfg_i.rebuild_chan] == CH_KILLED
            && (healthy & others) == others && !player_busy_i && !busy_o;
  end

  // Stops before the join: c leaving ISOLATED other than to REBUILDING, or another channel's kill
  // before the join. A kill of c wins over the join's REBUILDING in sf_ras, so Rejoin sees it. The
  // join acknowledge comes one cycle after the groups' (the join), so another channel's kill that
  // shows beside it took effect in the join or later and counts as after the join.
  assign own_lost = (phase_q == PhaseRejoin) ? !(own_state inside {CH_ISOLATED, CH_REBUILDING})
                                             : own_state != CH_ISOLATED;
  assign stop_before_join = (phase_q inside {PhaseIsolate, PhasePlay} && other_killed)
                         || (phase_q == PhaseQuiesce && other_killed && !join_ack_i)
                         || (phase_q inside {PhasePlay, PhaseQuiesce, PhaseRejoin} && own_lost);

  // After the join, c leaving REBUILDING stops at once. Another channel's kill stops the walk, but
  // during the join only once the join refreshes are done, so c never serves without them.
  assign stop_after_join =
      (phase_q == PhaseRefresh
       && (own_state != CH_REBUILDING || (other_killed && &join_refresh_done_i)))
      || (phase_q == PhaseWalk && (other_killed || own_state != CH_REBUILDING));

  // Sequencer
  always_comb begin
    phase_d     = phase_q;
    done_d      = done_q;
    set_valid_d = 1'b0;
    set_state_d = CH_HEALTHY;
    end_d       = '0;
    end_d.chan  = chan_q;
    restart     = 1'b0;

    case (phase_q)
      PhaseIdle, PhaseStopped: begin
        if (phase_q == PhaseStopped && own_state != CH_REBUILDING) begin
          phase_d = PhaseIdle;
        end
        if (start_ok) begin
          phase_d     = PhaseIsolate;
          done_d      = 1'b0;
          set_valid_d = 1'b1;
          set_state_d = CH_ISOLATED;
        end
      end
      PhaseIsolate: begin
        if (own_state == CH_ISOLATED) begin
          phase_d = PhasePlay;
        end
      end
      PhasePlay: begin
        if (!play_wait_q && !player_busy_i && enable_i) begin
          phase_d = PhaseQuiesce;
        end
      end
      PhaseQuiesce: begin
        if (join_ack_i) begin
          phase_d     = PhaseRejoin;
          set_valid_d = 1'b1;
          set_state_d = CH_REBUILDING;
          restart     = 1'b1;
        end
      end
      PhaseRejoin: begin
        if (own_state == CH_REBUILDING) begin
          phase_d = PhaseRefresh;
        end
      end
      PhaseRefresh: begin
        if (&join_refresh_done_i) begin
          phase_d = PhaseWalk;
        end
      end
      PhaseWalk: begin
        if (&finished) begin
          phase_d     = PhaseIdle;
          done_d      = 1'b1;
          set_valid_d = 1'b1;
          set_state_d = CH_HEALTHY;
          end_d.valid = 1'b1;
        end
      end
      default: phase_d = PhaseIdle;
    endcase

    // Before the join c has never been back in service, so a stop returns it to KILLED. sf_ras
    // applies the join's REBUILDING only to a channel still ISOLATED, so a kill in the cycle of
    // the change stands and Rejoin sees it. Either stop releases the join request.
    if (stop_before_join) begin
      phase_d       = PhaseIdle;
      set_valid_d   = own_state == CH_ISOLATED;
      set_state_d   = CH_KILLED;
      end_d.valid   = 1'b1;
      end_d.stopped = 1'b1;
    end else if (stop_after_join) begin
      phase_d       = (own_state == CH_REBUILDING) ? PhaseStopped : PhaseIdle;
      set_valid_d   = 1'b0;
      done_d        = 1'b0;
      end_d.valid   = 1'b1;
      end_d.stopped = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PhaseIdle;
      chan_q      <= '0;
      done_q      <= 1'b0;
      play_wait_q <= 1'b0;
      set_valid_o <= 1'b0;
      set_chan_o  <= '0;
      set_state_o <= CH_HEALTHY;
      end_o       <= '0;
    end else begin
      phase_q     <= phase_d;
      done_q      <= done_d;
      play_wait_q <= player_start_o;
      if (start_ok && phase_d == PhaseIsolate) begin
        chan_q <= rebuild_cfg_i.rebuild_chan;
      end
      set_valid_o <= set_valid_d;
      set_chan_o  <= (start_ok && phase_d == PhaseIsolate) ? rebuild_cfg_i.rebuild_chan : chan_q;
      set_state_o <= set_state_d;
      end_o       <= end_d;
    end
  end

  assign chan_o           = chan_q;
  assign player_start_o   = phase_q == PhaseIsolate && own_state == CH_ISOLATED && !other_killed;
  assign player_stop_o    = stop_before_join;
  assign player_isolate_o = phase_q inside {PhaseIsolate, PhasePlay};
  assign join_req_o       = phase_q inside {PhaseQuiesce, PhaseRejoin, PhaseRefresh};
  assign join_refresh_o   = phase_q == PhaseRefresh;
  assign walking          = phase_q == PhaseWalk && enable_i && own_state == CH_REBUILDING;
  assign busy_o           = (phase_q != PhaseIdle && phase_q != PhaseStopped) || !(&drained);
  assign done_o           = done_q;

  // Group walks
  for (genvar g = 0; g < NumGroups; g++) begin : g_walk
    logic done_valid;
    assign done_valid = step_done_valid_i[g] && step_done_i[g].kind == MNT_REBUILD;

    sf_rebuild_group #(
        .StepDepth  (StepDepth),
        .WindowDepth(WindowDepth)
    ) u_group (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .pop_cfg_i   (pop_cfg_i),
        .share_i     (rebuild_cfg_i.rebuild_share),
        .restart_i   (restart),
        .run_i       (walking),
        .freeze_i    (phase_q == PhaseStopped),
        .step_valid_o(step_valid_o[g]),
        .step_o      (step_o[g]),
        .step_ready_i(step_ready_i[g]),
        .done_valid_i(done_valid),
        .done_addr_i (step_done_i[g].addr),
        .watermark_o (watermark_o[g]),
        .finished_o  (finished[g]),
        .drained_o   (drained[g]),
        .position_o  (position_o[g])
    );

    // A group whose walk is complete reads c everywhere while the other group finishes
    assign active_o[g] = (phase_q inside {PhaseRejoin, PhaseRefresh, PhaseWalk} && !finished[g])
                      || (phase_q == PhaseStopped && !finished[g]);
  end

  // Sequencer invariants
  `SF_ASSERT_NEVER(StepOutsideWalk, |step_valid_o && phase_q != PhaseWalk, clk_i, rst_ni)
  `SF_ASSERT(WalkWithoutRebuilding,
             phase_q == PhaseWalk && own_state != CH_REBUILDING |=> phase_q != PhaseWalk, clk_i,
             rst_ni)
  `SF_ASSERT_NEVER(RefreshWithoutJoin, join_refresh_o && !join_req_o, clk_i, rst_ni)
  `SF_ASSERT(JoinAckHeld, join_ack_i && phase_q == PhaseQuiesce |-> join_req_o, clk_i, rst_ni)
  `SF_ASSERT(EndOnePulse, end_o.valid |=> !end_o.valid, clk_i, rst_ni)
  `SF_ASSERT_NEVER(ActiveWhileIdle, |active_o && phase_q == PhaseIdle, clk_i, rst_ni)
  // The join never hangs and c never serves without its join refreshes: Rejoin ends as soon as
  // c is out of ISOLATED, the join refresh phase hands c to the walk only once both groups are
  // done, and no join phase lasts beyond JoinLimit cycles.
  `SF_ASSERT(RejoinLeaves,
             phase_q == PhaseRejoin && own_state != CH_ISOLATED |=> phase_q != PhaseRejoin, clk_i,
             rst_ni)
  `SF_ASSERT(RejoinKilledStops,
             phase_q == PhaseRejoin && own_state == CH_KILLED
             |=> phase_q == PhaseIdle && !join_req_o, clk_i, rst_ni)
  `SF_ASSERT(ServiceAfterJoinRefresh,
             phase_q == PhaseRefresh && own_state == CH_REBUILDING && phase_d != PhaseRefresh
             |-> &join_refresh_done_i, clk_i, rst_ni)
  `SF_ASSERT(JoinStopsOnlyOnOwnLoss,
             phase_q inside {PhaseRejoin, PhaseRefresh}
             && own_state inside {CH_ISOLATED, CH_REBUILDING} |-> phase_d != PhaseIdle, clk_i,
             rst_ni)
`ifndef SYNTHESIS
  localparam int unsigned JoinLimit = 8192;
  int unsigned join_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_cycles <= 0;
    end else begin
      join_cycles <= (join_req_o && phase_d == phase_q) ? join_cycles + 1 : 0;
    end
  end

  `SF_ASSERT_NEVER(JoinStuck, join_req_o && join_cycles >= JoinLimit, clk_i, rst_ni)
`endif
  `SF_COVER(KillInRejoin, phase_q == PhaseRejoin && own_state == CH_KILLED, clk_i, rst_ni)
  `SF_COVER(OtherKillInJoinRefresh, phase_q == PhaseRefresh && other_killed, clk_i, rst_ni)
  `SF_COVER(RebuildCompleted, end_o.valid && !end_o.stopped, clk_i, rst_ni)
  `SF_COVER(RebuildStopped, end_o.valid && end_o.stopped, clk_i, rst_ni)
  `SF_COVER(WalkPaused, phase_q == PhaseWalk && !enable_i, clk_i, rst_ni)

endmodule
