// Unit bench of the rebuild sequencer and group walks against the channel-state block of sf_ras,
// the schedulers' join refresh, and models of the register block's quiesce, the groups' quiesce
// acknowledge and the maintenance ports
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

  // Channel states in sf_ras's own block. Firmware writes come from fw_write, or at a chosen
  // cycle from kill_at: the kill then takes effect (state_d) in cycle kill_at, through CHAN_CMD
  // or through a stuck alert.
  logic                   fw_valid = 1'b0;
  logic             [2:0] fw_chan = '0;
  chan_state_e            fw_state = CH_KILLED;
  int                     kill_at = -1;
  int                     kill_chan = 0;
  bit                     kill_stuck = 0;
  logic                   timed_kill = 1'b0;
  logic [NumChannels-1:0] stuck = '0;
  logic                   cmd_valid;
  logic             [2:0] cmd_chan;
  chan_state_e            cmd_state;

  always_ff @(posedge clk) begin
    cycle      <= cycle + 1;
    timed_kill <= kill_at >= 0 && cycle + 1 == kill_at && !kill_stuck;
    stuck      <= (kill_at >= 0 && cycle + 1 == kill_at && kill_stuck) ? NumChannels'(1) << kill_chan
                                                                        : '0;
  end

  assign cmd_valid = fw_valid || timed_kill;
  assign cmd_chan  = timed_kill ? 3'(kill_chan) : fw_chan;
  assign cmd_state = timed_kill ? CH_KILLED : fw_state;

  sf_ras_state u_state (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .auto_kill_i   (1'b0),
      .over_i        ('0),
      .stuck_i       (stuck),
      .cmd_valid_i   (cmd_valid),
      .cmd_chan_i    (cmd_chan),
      .cmd_state_i   (cmd_state),
      .rb_set_valid_i(set_valid),
      .rb_set_chan_i (set_chan),
      .rb_set_state_i(set_state),
      .state_o       (state),
      .kill_o        (),
      .second_o      (),
      .isolating_o   ()
  );

  task automatic fw_write(int chan, chan_state_e st);
    @(posedge clk);
    fw_valid <= 1'b1;
    fw_chan  <= 3'(chan);
    fw_state <= st;
    @(posedge clk);
    fw_valid <= 1'b0;
  endtask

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

  // Register block's quiesce as in sf_csr_regs: the join acknowledge follows the cycle in which
  // both groups acknowledge, and after a release the block waits for both acknowledges to drop
  typedef enum logic [1:0] {QIdle, QWait, QHold, QRelease} quiesce_e;
  quiesce_e               quiesce_q = QIdle;
  quiesce_e               quiesce_d;
  logic                   quiesce_req = 1'b0;
  logic [NumGroups-1:0]   group_ack = '0;
  int                     quiesce_wait[NumGroups];
  int                     ack_delay[NumGroups] = '{15, 19};

  always_comb begin
    quiesce_d = quiesce_q;
    case (quiesce_q)
      QIdle:    if (join_req) quiesce_d = QWait;
      QWait:    if (&group_ack) quiesce_d = QHold;
      QHold:    if (!join_req) quiesce_d = QRelease;
      QRelease: if (group_ack == '0) quiesce_d = QIdle;
      default:  quiesce_d = QIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesce_q   <= QIdle;
      quiesce_req <= 1'b0;
      join_ack    <= 1'b0;
    end else begin
      quiesce_q   <= quiesce_d;
      quiesce_req <= quiesce_d inside {QWait, QHold};
      join_ack    <= quiesce_d == QHold && join_req;
    end
  end

  // Each group acknowledges after its own delay (banks closed, pipe empty) and picks again once
  // the request drops; the join refresh is the schedulers' own block
  logic [NumGroups-1:0]   refab_send;
  logic [NumGroups-1:0]   refab_sent;
  logic [NumGroups-1:0][MaxRanks-1:0] present;
  int                     refresh_wait = 0;

  for (genvar g = 0; g < NumGroups; g++) begin : g_sched
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_ack[g]    <= 1'b0;
        quiesce_wait[g] <= 0;
      end else begin
        quiesce_wait[g] <= quiesce_req ? quiesce_wait[g] + 1 : 0;
        group_ack[g]    <= quiesce_req && (group_ack[g] || quiesce_wait[g] >= ack_delay[g]);
      end
    end

    // Group 1's sends are held for a few cycles, as by a retry, so the groups finish apart
    sf_sched_join u_join (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .pop_cfg_i      (pop),
        .join_refresh_i (join_refresh),
        .quiesced_i     (group_ack[g]),
        .send_ok_i      (g == 0 || refresh_wait >= 6),
        .row_valid_i    (refab_sent[g]),
        .self_refresh_i ('0),
        .rank_active_i  ('0),
        .all_closed_i   ('1),
        .all_act_ok_i   ('1),
        .any_ok_i       ('1),
        .ref_ok_i       ('1),
        .present_ranks_o(present[g]),
        .awake_o        (),
        .send_o         (refab_send[g]),
        .send_rank_o    (),
        .sent_o         (refab_sent[g]),
        .refresh_issue_o(),
        .refresh_done_o (join_done[g])
    );
  end

  always_ff @(posedge clk) refresh_wait <= join_refresh ? refresh_wait + 1 : 0;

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

  // Join record of a run, in cycles: the start, the first join request, the first cycle in which
  // both groups acknowledge (the join), the join acknowledge, c REBUILDING, the join refresh and
  // the first walk cycle. REFabs count per group while c is REBUILDING.
  int at_start = -1;
  int at_quiesce = -1;
  int at_ack = -1;
  int at_join_ack = -1;
  int at_rebuilding = -1;
  int at_refresh = -1;
  int at_walk = -1;
  int refabs[NumGroups];
  int refabs_any = 0;
  int join_high = 0;
  int ack_high = 0;
  logic join_req_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_start      <= -1;
      at_quiesce    <= -1;
      at_ack        <= -1;
      at_join_ack   <= -1;
      at_rebuilding <= -1;
      at_refresh    <= -1;
      at_walk       <= -1;
      refabs_any    <= 0;
      join_high     <= 0;
      ack_high      <= 0;
      join_req_q    <= 1'b0;
      for (int g = 0; g < NumGroups; g++) refabs[g] <= 0;
    end else begin
      if (cfg.rebuild_start && at_start < 0) at_start <= cycle;
      if (join_req && at_quiesce < 0) at_quiesce <= cycle;
      if (&group_ack && at_ack < 0) at_ack <= cycle;
      if (join_ack && at_join_ack < 0) at_join_ack <= cycle;
      if (state[rebuild_chan] == CH_REBUILDING && at_rebuilding < 0) at_rebuilding <= cycle;
      if (join_refresh && at_refresh < 0) at_refresh <= cycle;
      if (u_dut.walking && at_walk < 0) at_walk <= cycle;
      for (int g = 0; g < NumGroups; g++) begin
        if (refab_send[g] && state[rebuild_chan] == CH_REBUILDING) refabs[g] <= refabs[g] + 1;
      end
      refabs_any <= refabs_any + $countones(refab_send);
      // The groups never stay quiesced
      join_high  <= join_req ? join_high + 1 : 0;
      ack_high   <= (group_ack != '0) ? ack_high + 1 : 0;
      if (join_high == 3000) fail("join request held for 3000 cycles");
      if (ack_high == 3000) fail("groups quiesced for 3000 cycles");
      // c never goes back into service without a join REFab to every rank of both groups
      join_req_q <= join_req;
      if (join_req_q && !join_req && state[rebuild_chan] == CH_REBUILDING) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (refabs[g] != $countones(present[g]))
            fail($sformatf("join released with c REBUILDING after %0d of %0d REFabs in group %0d",
                           refabs[g], $countones(present[g]), g));
        end
      end
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    kill_at = -1;
    fw_valid <= 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      issued[g] = 0;
      stalled[g] = 0;
      hold[g] = -1;
      completed_count[g] = 0;
      complete[g].delete();
      due[g].delete();
      due_time[g].delete();
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic start(int chan, int share);
    fw_write(chan, CH_KILLED);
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
    fw_write(3, CH_KILLED);
    repeat (2) @(posedge clk);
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
    fw_write(1, CH_KILLED);
    repeat (4) @(posedge clk);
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
    fw_write(1, CH_KILLED);
    start(2, 64);
    repeat (5) @(posedge clk);
    check(!busy && state[2] == CH_KILLED, "start accepted with another channel out");
    fw_write(1, CH_HEALTHY);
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
    fw_write(3, CH_KILLED);
    repeat (2) @(posedge clk);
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

  // Undisturbed join, relative to the start
  int cal_quiesce, cal_ack, cal_join_ack, cal_rebuilding, cal_refresh, cal_walk;

  task automatic calibrate_join(int chan);
    $display("join timing");
    reset_all();
    ready_percent = 100;
    start(chan, 64);
    wait_joined(chan);
    repeat (20) @(posedge clk);
    cal_quiesce    = at_quiesce - at_start;
    cal_ack        = at_ack - at_start;
    cal_join_ack   = at_join_ack - at_start;
    cal_rebuilding = at_rebuilding - at_start;
    cal_refresh    = at_refresh - at_start;
    cal_walk       = at_walk - at_start;
    check(cal_join_ack == cal_ack + 1 && cal_rebuilding == cal_join_ack + 2 && cal_refresh > cal_rebuilding
          && cal_walk > cal_refresh, "join timing");
    for (int g = 0; g < NumGroups; g++) check(refabs[g] == $countones(present[g]), "join REFabs");
    $display("  after the start: join request %0d, both groups acknowledge (join) %0d, join acknowledge %0d,",
             cal_quiesce, cal_ack, cal_join_ack);
    $display("  c REBUILDING %0d, join refresh %0d, walk %0d", cal_rebuilding, cal_refresh, cal_walk);
  endtask

  // A kill of c (victim == chan) or of another channel that takes effect in cycle start + rel,
  // through CHAN_CMD or a stuck alert. A kill of c before it is REBUILDING leaves it KILLED as
  // before the join, one after it as after the join; either way the rebuild stops and both groups
  // resume. A kill of another channel before the join returns c to KILLED; from the join on, the
  // join completes with its REFabs and the walk stops at watermark zero.
  task automatic join_kill(int chan, int victim, int rel, bit by_stuck);
    int count_before;
    bit own;
    bit after;
    walk_pos_t frozen[NumGroups];
    string outcome;
    int errors_before;
    errors_before = errors;
    reset_all();
    ready_percent = 100;
    count_before = end_count;
    own = victim == chan;
    start(chan, 64);
    @(posedge clk);
    kill_chan  = victim;
    kill_stuck = by_stuck;
    kill_at    = at_start + rel;
    while (cycle < kill_at + 700) @(posedge clk);
    frozen[0] = watermark[0];
    frozen[1] = watermark[1];
    check(!join_req && quiesce_q == QIdle && group_ack == '0, $sformatf("rel %0d: groups still quiesced", rel));
    check(!busy && !walk_done, $sformatf("rel %0d: REBUILD_BUSY or DONE after the stop", rel));
    check(end_count == count_before + 1 && last_end.stopped && last_end.chan == 3'(chan),
          $sformatf("rel %0d: %0d end events, not one stop", rel, end_count - count_before));
    check(state[victim] == CH_KILLED, $sformatf("rel %0d: killed channel not KILLED", rel));
    if (own) begin
      after = at_rebuilding >= 0;
      check(after == (rel >= cal_rebuilding), $sformatf("rel %0d: c REBUILDING before its kill", rel));
      check(active == '0 && step_valid == '0, $sformatf("rel %0d: walk active after c was killed", rel));
      outcome = after ? "c killed after the join" : "c killed before the join";
    end else begin
      after = rel >= cal_ack;
      if (!after) begin
        check(state[chan] == CH_KILLED && refabs_any == 0 && active == '0,
              $sformatf("rel %0d: kill before the join did not return c to KILLED", rel));
      end else begin
        check(state[chan] == CH_REBUILDING && active == '1,
              $sformatf("rel %0d: kill after the join did not leave c REBUILDING", rel));
        for (int g = 0; g < NumGroups; g++) begin
          check(refabs[g] == $countones(present[g]),
                $sformatf("rel %0d: group %0d sent %0d join REFabs", rel, g, refabs[g]));
        end
        if (rel < cal_walk) begin
          check(issued[0] + issued[1] == 0 && watermark == '0,
                $sformatf("rel %0d: walk stepped after a kill during the join", rel));
        end
        repeat (200) @(posedge clk);
        check(watermark[0] == frozen[0] && watermark[1] == frozen[1] && step_valid == '0,
              $sformatf("rel %0d: watermark moved after the stop", rel));
      end
      outcome = after ? "another killed after the join" : "another killed before the join";
    end
    $display("  %s ch %0d %s at join%s%0d: c %s, REFabs %0d/%0d, %s", errors == errors_before ? "ok    " : "FAILED",
             victim, by_stuck ? "stuck" : "CHAN_CMD", rel < cal_ack ? "-" : "+",
             rel < cal_ack ? cal_ack - rel : rel - cal_ack, state[chan].name(), refabs[0], refabs[1], outcome);
  endtask

  // Every cycle of the join: from before the join request until the walk has started
  task automatic test_join_kills();
    $display("test_join_kills");
    calibrate_join(2);
    for (int rel = cal_quiesce - 1; rel <= cal_walk + 3; rel++) join_kill(2, 2, rel, 0);
    for (int rel = cal_quiesce - 1; rel <= cal_walk + 3; rel++) join_kill(2, 3, rel, 0);
    calibrate_join(1);
    for (int rel = cal_ack - 3; rel <= cal_walk + 1; rel++) join_kill(1, 1, rel, 1);
    for (int rel = cal_ack - 3; rel <= cal_walk + 1; rel++) join_kill(1, 0, rel, 1);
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
    test_join_kills();
    if (errors == 0) $display("PASS rebuild_unit");
    else $display("FAIL rebuild_unit (%0d errors)", errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
