// Unit bench of the rebuild sequencer and group walks against models of the channel states, the
// register block's quiesce, the schedulers' join refresh and the maintenance ports
`timescale 1ns / 1ps

module tb_rebuild;
  import sf_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                                 enable;
  rebuild_cfg_t                         cfg;
  pop_cfg_t                             pop;
  chan_state_e  [NumChannels-1:0]       state;
  logic                                 player_start;
  logic                                 player_stop;
  logic                                 player_isolate;
  logic         [2:0]                   rebuild_chan;
  logic                                 player_busy;
  logic                                 join_req;
  logic                                 join_ack;
  logic                                 join_refresh;
  logic         [NumGroups-1:0]         join_done;
  logic                                 set_valid;
  logic         [2:0]                   set_chan;
  chan_state_e                          set_state;
  logic         [NumGroups-1:0]         active;
  walk_pos_t    [NumGroups-1:0]         watermark;
  logic         [NumGroups-1:0]         step_valid;
  mnt_req_t     [NumGroups-1:0]         step;
  logic         [NumGroups-1:0]         step_ready;
  logic         [NumGroups-1:0]         done_valid;
  mnt_done_t    [NumGroups-1:0]         done;
  logic                                 busy;
  logic                                 walk_done;
  logic         [NumGroups-1:0][31:0]   position;
  rebuild_end_t                         end_event;

  sf_rebuild_walk u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_i           (enable),
      .rebuild_cfg_i      (cfg),
      .pop_cfg_i          (pop),
      .chan_state_i       (state),
      .player_start_o     (player_start),
      .player_stop_o      (player_stop),
      .player_isolate_o   (player_isolate),
      .chan_o             (rebuild_chan),
      .player_busy_i      (player_busy),
      .join_req_o         (join_req),
      .join_ack_i         (join_ack),
      .join_refresh_o     (join_refresh),
      .join_refresh_done_i(join_done),
      .set_valid_o        (set_valid),
      .set_chan_o         (set_chan),
      .set_state_o        (set_state),
      .active_o           (active),
      .watermark_o        (watermark),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .step_ready_i       (step_ready),
      .step_done_valid_i  (done_valid),
      .step_done_i        (done),
      .busy_o             (busy),
      .done_o             (walk_done),
      .position_o         (position),
      .end_o              (end_event)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Channel states as sf_ras keeps them
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (set_valid) state[set_chan] <= set_state;
  end

  // Player: busy for a while after each start, or until a stop
  int player_left = 0;
  int player_stops = 0;
  always_ff @(posedge clk) begin
    if (!rst_n) player_left <= 0;
    else if (player_stop) player_left <= 0;
    else if (player_start) player_left <= 40;
    else if (player_left > 0) player_left <= player_left - 1;
    if (rst_n && player_stop && player_left > 0) player_stops <= player_stops + 1;
  end
  assign player_busy = player_left > 0;

  // Quiesce and join refresh
  int ack_wait = 0;
  int refresh_wait = 0;
  always_ff @(posedge clk) begin
    if (!join_req) begin
      ack_wait <= 0;
      join_ack <= 1'b0;
    end else begin
      ack_wait <= ack_wait + 1;
      join_ack <= ack_wait >= 17;
    end
    refresh_wait <= join_refresh ? refresh_wait + 1 : 0;
  end
  assign join_done = (join_refresh && refresh_wait >= 9) ? '1 : '0;

  // Lines between the watermark and the walk head, and the bucket cap in steps of the step table
  localparam int Window = 256;
  localparam int TokenCap = MaintDepth * 256;
  localparam int StallCycles = TokenCap / 64 + 100;

  // Observation counters of each group
  function automatic longint obs(int g, int which);
    longint value[5];
    if (g == 0) begin
      value = '{u_dut.g_walk[0].u_group.obs_walk_cycles, u_dut.g_walk[0].u_group.obs_walk_steps,
                u_dut.g_walk[0].u_group.obs_blk_tokens, u_dut.g_walk[0].u_group.obs_blk_window,
                u_dut.g_walk[0].u_group.obs_blk_sched};
    end else begin
      value = '{u_dut.g_walk[1].u_group.obs_walk_cycles, u_dut.g_walk[1].u_group.obs_walk_steps,
                u_dut.g_walk[1].u_group.obs_blk_tokens, u_dut.g_walk[1].u_group.obs_blk_window,
                u_dut.g_walk[1].u_group.obs_blk_sched};
    end
    return value[which];
  endfunction

  localparam int ObsCycles = 0;
  localparam int ObsSteps = 1;
  localparam int ObsTokens = 2;
  localparam int ObsWindow = 3;
  localparam int ObsSched = 4;

  // Steps and port stalls as the bench saw them; blocked causes within the running cycles
  task automatic check_obs(string what);
    for (int g = 0; g < NumGroups; g++) begin
      if (obs(g, ObsSteps) != longint'(issued[g]))
        fail($sformatf("%s: group %0d counted %0d steps, %0d sent", what, g, obs(g, ObsSteps), issued[g]));
      if (obs(g, ObsSched) != longint'(stalled[g]))
        fail($sformatf("%s: group %0d counted %0d port stalls, %0d seen", what, g, obs(g, ObsSched),
                       stalled[g]));
      if (obs(g, ObsSteps) + obs(g, ObsTokens) + obs(g, ObsWindow) + obs(g, ObsSched) > obs(g, ObsCycles))
        fail($sformatf("%s: group %0d counts more steps and blocked cycles than walk cycles", what, g));
    end
  endtask

  // Population and line numbering
  int lines;
  int rank_bits;

  function automatic walk_pos_t pos_of(int number);
    walk_pos_t p;
    int n;
    p = '0;
    n = number;
    p.bg   = BgWidth'(n & ((1 << pop.bg_log2) - 1));
    n      = n >> pop.bg_log2;
    p.bank = BankWidth'(n & ((1 << pop.bank_log2) - 1));
    n      = n >> pop.bank_log2;
    p.col  = ColWidth'(n & 127);
    n      = n >> 7;
    p.row  = RowWidth'(n & ((1 << pop.row_bits) - 1));
    n      = n >> pop.row_bits;
    p.rank = RankWidth'(n);
    return p;
  endfunction

  function automatic int number_of(walk_pos_t p);
    int n;
    n = int'(p.rank);
    n = (n << pop.row_bits) | int'(p.row);
    n = (n << 7) | int'(p.col);
    n = (n << pop.bank_log2) | int'(p.bank);
    n = (n << pop.bg_log2) | int'(p.bg);
    return n;
  endfunction

  // Maintenance ports: up to 24 steps in flight, completed out of order after a random latency
  int  latency_min = 30;
  int  latency_span = 90;
  int  ready_percent = 100;
  bit  ordered = 0;
  int  hold[NumGroups] = '{-1, -1};
  int  stalled[NumGroups];
  int  issued[NumGroups];
  int  completed_count[NumGroups];
  bit  complete[NumGroups][int];
  int  due[NumGroups][$];
  int  due_time[NumGroups][$];

  for (genvar g = 0; g < NumGroups; g++) begin : g_port
    always_ff @(posedge clk) begin
      step_ready[g] <= (due[g].size() < MaintDepth - 1) && ($urandom_range(99) < ready_percent);
    end

    always_ff @(posedge clk) begin
      if (rst_n && step_valid[g] && !step_ready[g]) stalled[g]++;
      done_valid[g] <= 1'b0;
      if (rst_n && step_valid[g] && step_ready[g]) begin
        int n;
        n = number_of(walk_pos(step[g].addr));
        if (n != issued[g]) fail($sformatf("group %0d step for line %0d, expected %0d", g, n, issued[g]));
        if (step[g].kind != MNT_REBUILD) fail("step kind is not rebuild");
        if (pos_of(n) != walk_pos(step[g].addr)) fail("step outside the population");
        issued[g]++;
        due[g].push_back(n);
        due_time[g].push_back(cycle + latency_min + $urandom_range(latency_span));
      end
      if (due[g].size() != 0) begin
        int pick;
        pick = ordered ? 0 : $urandom_range(due[g].size() - 1);
        if (due_time[g][pick] <= cycle && due[g][pick] != hold[g]) begin
          done_valid[g]       <= 1'b1;
          done[g]             <= '0;
          done[g].addr.rank   <= pos_of(due[g][pick]).rank;
          done[g].addr.row    <= pos_of(due[g][pick]).row;
          done[g].addr.col    <= pos_of(due[g][pick]).col;
          done[g].addr.bank   <= pos_of(due[g][pick]).bank;
          done[g].addr.bg     <= pos_of(due[g][pick]).bg;
          done[g].kind        <= MNT_REBUILD;
          done[g].result      <= ($urandom_range(9) == 0) ? MNT_DIRTY : MNT_WRITTEN;
          complete[g][due[g][pick]] = 1'b1;
          completed_count[g]++;
          due[g].delete(pick);
          due_time[g].delete(pick);
        end
      end
    end
  end

  // The watermark never passes a line whose step is not complete
  for (genvar g = 0; g < NumGroups; g++) begin : g_mark
    int last_mark = 0;
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_mark <= 0;
      end else if (active[g]) begin
        int n;
        n = number_of(watermark[g]);
        for (int k = last_mark; k < n; k++) begin
          if (!complete[g].exists(k)) fail($sformatf("group %0d watermark passed line %0d", g, k));
        end
        if (n < last_mark) fail($sformatf("group %0d watermark went back", g));
        if (issued[g] - n > Window)
          fail($sformatf("group %0d holds %0d lines between watermark and walk head", g, issued[g] - n));
        last_mark <= n;
      end
    end
  end

  int end_count = 0;
  rebuild_end_t last_end;
  always_ff @(posedge clk) begin
    if (end_event.valid) begin
      end_count <= end_count + 1;
      last_end  <= end_event;
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      issued[g] = 0;
      stalled[g] = 0;
      hold[g] = -1;
      completed_count[g] = 0;
      complete[g].delete();
      due[g].delete();
      due_time[g].delete();
    end
    for (int c = 0; c < NumChannels; c++) state[c] = CH_HEALTHY;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic start(int chan, int share);
    state[chan] = CH_KILLED;
    cfg.rebuild_chan = 3'(chan);
    cfg.rebuild_share = 7'(share);
    @(posedge clk);
    cfg.rebuild_start <= 1'b1;
    @(posedge clk);
    cfg.rebuild_start <= 1'b0;
  endtask

  task automatic wait_joined(int chan);
    int waited = 0;
    while (!(state[chan] == CH_REBUILDING && !join_req) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) fail("join did not complete");
  endtask

  task automatic check(bit ok, string what);
    if (!ok) fail(what);
  endtask

  // Full rebuild with random latencies and port stalls
  task automatic test_full();
    int waited = 0;
    int count_before;
    $display("test_full");
    reset_all();
    ready_percent = 70;
    count_before = end_count;
    start(2, 64);
    repeat (5) @(posedge clk);
    check(state[2] == CH_ISOLATED, "channel not isolated after start");
    check(player_isolate, "player not sending to the channel alone");
    check(rebuild_chan == 3'd2, "player channel");
    check(busy, "busy not set");
    wait_joined(2);
    while (busy && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    repeat (3) @(posedge clk);
    check(state[2] == CH_HEALTHY, "channel not healthy at the end");
    check(walk_done, "done not set");
    check(end_count == count_before + 1 && !last_end.stopped && last_end.chan == 3'd2,
          "end event of a completed rebuild");
    for (int g = 0; g < NumGroups; g++) begin
      check(issued[g] == lines, $sformatf("group %0d issued %0d of %0d lines", g, issued[g], lines));
      check(position[g] == '1, "WALK_POS after the end");
    end
    check(active == '0, "walk still active after the end");
    check_obs("full walk");
    $display("  lines per group %0d, cycles %0d, group 0 walk cycles %0d, steps %0d, blocked by tokens %0d, window %0d, port %0d",
             lines, waited, obs(0, ObsCycles), obs(0, ObsSteps), obs(0, ObsTokens), obs(0, ObsWindow),
             obs(0, ObsSched));
  endtask

  // Progress against the share with a port that keeps up
  task automatic test_share(int share);
    int start_mark;
    int cycles = 20000;
    real rate;
    real expected;
    $display("test_share %0d", share);
    pop.row_bits = 5'd6;
    reset_all();
    ready_percent = 100;
    latency_min = 60;
    latency_span = 0;
    start(1, share);
    wait_joined(1);
    repeat (2000) @(posedge clk);
    start_mark = number_of(watermark[0]);
    repeat (cycles) @(posedge clk);
    rate = real'(number_of(watermark[0]) - start_mark) / real'(cycles);
    expected = real'(share) / 256.0;
    $display("  share %0d: %f lines per cycle, expected %f", share, rate, expected);
    check(rate > expected * 0.95 && rate < expected * 1.05, "progress outside 5% of the share");
    pop.row_bits = 5'd2;
    latency_min = 30;
    latency_span = 90;
  endtask

  // A second kill freezes the watermark; c stays REBUILDING and erased above it
  task automatic test_second_kill();
    walk_pos_t frozen[NumGroups];
    int count_before;
    $display("test_second_kill");
    reset_all();
    ready_percent = 100;
    count_before = end_count;
    start(0, 64);
    wait_joined(0);
    repeat (3000) @(posedge clk);
    state[3] = CH_KILLED;
    repeat (3) @(posedge clk);
    frozen[0] = watermark[0];
    frozen[1] = watermark[1];
    check(due[0].size() + due[1].size() != 0, "no steps in flight at the stop");
    check(busy, "busy cleared while steps of the stopped rebuild are in flight");
    while (due[0].size() + due[1].size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    check(!busy, "busy still set after the last step of the stopped rebuild");
    repeat (500) @(posedge clk);
    check(!busy && !walk_done, "busy or done after a stop");
    check(state[0] == CH_REBUILDING, "channel left REBUILDING after a stop");
    check(active == '1, "walk inactive after a stop");
    check(watermark[0] == frozen[0] && watermark[1] == frozen[1], "watermark moved after a stop");
    check(step_valid == '0, "steps after a stop");
    check(end_count == count_before + 1 && last_end.stopped && last_end.chan == 3'd0,
          "end event of a stopped rebuild");
  endtask

  // A kill of another channel before the join sends c back to KILLED
  task automatic test_kill_before_join();
    int count_before;
    int stops_before;
    $display("test_kill_before_join");
    reset_all();
    count_before = end_count;
    stops_before = player_stops;
    start(4, 32);
    repeat (10) @(posedge clk);
    state[1] = CH_KILLED;
    repeat (5) @(posedge clk);
    check(state[4] == CH_KILLED, "channel not returned to KILLED");
    check(!busy && !join_req, "busy or join after a stop");
    check(player_stops == stops_before + 1 && !player_busy, "init list not stopped with the rebuild");
    check(end_count == count_before + 1 && last_end.stopped, "end event of a stop before the join");
  endtask

  // ENABLE clear pauses the walk; a start with another channel out is ignored
  task automatic test_pause_and_ignored_start();
    int mark;
    $display("test_pause");
    reset_all();
    state[1] = CH_KILLED;
    start(2, 64);
    repeat (5) @(posedge clk);
    check(!busy && state[2] == CH_KILLED, "start accepted with another channel out");
    state[1] = CH_HEALTHY;
    start(2, 64);
    wait_joined(2);
    repeat (500) @(posedge clk);
    enable = 1'b0;
    repeat (200) @(posedge clk);
    mark = issued[0];
    repeat (500) @(posedge clk);
    check(issued[0] == mark, "steps admitted while disabled");
    enable = 1'b1;
    repeat (500) @(posedge clk);
    check(issued[0] > mark, "walk did not resume");
  endtask

  // A kill of c after the join stops the walk and leaves c KILLED
  task automatic test_kill_own_after_join();
    int count_before;
    int mark;
    $display("test_kill_own_after_join");
    reset_all();
    ready_percent = 100;
    count_before = end_count;
    start(3, 64);
    wait_joined(3);
    repeat (1000) @(posedge clk);
    state[3] <= CH_KILLED;
    repeat (3) @(posedge clk);
    mark = issued[0];
    repeat (300) @(posedge clk);
    check(state[3] == CH_KILLED, "channel left KILLED after its own kill");
    check(!busy && !walk_done && active == '0, "walk still running after its channel was killed");
    check(issued[0] == mark && step_valid == '0, "steps after the channel was killed");
    check(end_count == count_before + 1 && last_end.stopped && last_end.chan == 3'd3,
          "end event of a rebuild stopped by its own channel");
  endtask

  // SHARE changed in mid-walk, with 0 stopping admission at once
  task automatic test_share_change();
    int mark;
    $display("test_share_change");
    reset_all();
    ready_percent = 100;
    start(1, 64);
    wait_joined(1);
    repeat (500) @(posedge clk);
    cfg.rebuild_share = 7'd0;
    @(posedge clk);
    mark = issued[0];
    repeat (500) @(posedge clk);
    check(issued[0] == mark, "steps admitted with SHARE 0");
    cfg.rebuild_share = 7'd32;
    repeat (500) @(posedge clk);
    check(issued[0] > mark, "walk did not resume after SHARE was set again");
  endtask

  // One slow step fills the window across its wrap at 256; the walk stalls and catches up
  task automatic test_window_full();
    int held = 300;
    int waited = 0;
    int mark;
    int sent;
    longint blocked;
    $display("test_window_full");
    reset_all();
    ready_percent = 100;
    latency_min = 5;
    latency_span = 20;
    hold[0] = held;
    start(2, 64);
    wait_joined(2);
    while (issued[0] - number_of(watermark[0]) < Window && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, "window never filled");
    check(number_of(watermark[0]) == held, "watermark not held at the slow line");
    check(issued[0] == held + Window, "window full at the wrong line");
    sent = issued[0];
    blocked = obs(0, ObsWindow);
    // Long enough for SHARE 64 to fill the bucket from empty
    repeat (StallCycles) @(posedge clk);
    check(issued[0] == sent && step_valid[0] == 1'b0, "steps sent with the window full");
    check(obs(0, ObsWindow) - blocked >= StallCycles - 5, "window stall not counted");
    check(u_dut.g_walk[0].u_group.tokens_q == TokenCap, "token bucket not at its cap after the stall");
    check(issued[1] > sent + 100, "other group held back by the full window");
    $display("  window full at line %0d to %0d, %0d cycles counted as window stall",
             held, held + Window - 1, obs(0, ObsWindow) - blocked);
    hold[0] = -1;
    repeat (300) @(posedge clk);
    mark = number_of(watermark[0]);
    check(mark >= held + Window, $sformatf("watermark at %0d after the slow line completed", mark));
    check(issued[0] > sent, "walk did not resume");
    check_obs("window full");
    latency_min = 30;
    latency_span = 90;
  endtask

  initial begin
    enable = 1'b1;
    cfg = '0;
    pop = '0;
    pop.two_ranks = 1'b1;
    pop.bg_log2   = 2'd1;
    pop.bank_log2 = 2'd1;
    pop.row_bits  = 5'd2;
    lines = 2 * 2 * 2 * 4 * 128;
    test_full();
    pop.bg_log2   = 2'd3;
    pop.bank_log2 = 2'd2;
    pop.row_bits  = 5'd1;
    lines = 2 * 8 * 4 * 2 * 128;
    test_full();
    pop.bg_log2   = 2'd1;
    pop.bank_log2 = 2'd1;
    pop.row_bits  = 5'd2;
    lines = 2 * 2 * 2 * 4 * 128;
    ordered = 1;
    test_share(13);
    test_share(32);
    test_share(64);
    ordered = 0;
    test_second_kill();
    test_kill_before_join();
    test_pause_and_ignored_start();
    test_kill_own_after_join();
    test_share_change();
    test_window_full();
    if (errors == 0) $display("PASS rebuild_unit");
    else $display("FAIL rebuild_unit (%0d errors)", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
