// Kills and timing commits that meet the rebuild join or a quiesce

virtual class sf_join_test_base extends sf_rebuild_test_base;
  localparam int History = 8192;

  // Latest retirement among the commands that reached the PHY before each cycle
  longint retire_before[History];
  longint retire_max;
  bit     monitoring;

  // PHY commands of the last cycles, for the commit analysis
  longint cmd_stamp[$];
  int     cmd_group[$];
  int     cmd_kind[$];

  localparam int KindOther = 0;
  localparam int KindAccess = 1;
  localparam int KindPreab = 2;
  localparam int KindRefsb = 3;

  // Join watch of the current rebuild
  bit     armed;
  longint arm_time;
  longint join_at = -1;
  bit     refab_got[5][2][4];
  int     unrefreshed;
  int     join_early;
  bit     check_join_retire;
  bit     kill_issued[5];
  longint last_refresh[2];
  longint refsb_first = -1;
  int     refsb_firsts;

  // Cycles of a CHAN_CMD write and a CTRL write, called right after a rising edge
  int     chan_cmd_cycles = -1;
  int     ctrl_cycles = -1;

  function new(string name);
    super.new(name);
    last_refresh = '{-1, -1};
  endfunction

  // ---------------------------------------------------------------------------
  // PHY watch
  // ---------------------------------------------------------------------------

  function longint retired_by(longint stamp);
    if (env.now() - stamp >= History - 4) return retire_max;
    return retire_before[stamp % History];
  endfunction

  local function void note(longint now, int group, int kind, int window, bit first);
    if (now + window > retire_max) retire_max = now + window;
    if (!first) return;
    cmd_stamp.push_back(now);
    cmd_group.push_back(group);
    cmd_kind.push_back(kind);
  endfunction

  local function void sample();
    longint   now;
    phy_row_t row;
    phy_col_t col;
    bit       seen_row[2];
    bit       seen_col[2];
    int       ca;
    int       aw;
    now = env.now();
    ca  = env.fw.ca_window;
    aw  = env.fw.alert_window;
    retire_before[now % History] = retire_max;
    while (cmd_stamp.size() != 0 && cmd_stamp[0] < now - 6000) begin
      void'(cmd_stamp.pop_front());
      void'(cmd_group.pop_front());
      void'(cmd_kind.pop_front());
    end

    // Every channel's commands count for retirement, the log keeps one per group and slot
    seen_row = '{0, 0};
    seen_col = '{0, 0};
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        row = env.phy_vif[c].row[g];
        col = env.phy_vif[c].col[g];
        if (row.op != ROW_NOP) begin
          note(now, g, row.op == ROW_ACT ? KindAccess : row.op == ROW_PREAB ? KindPreab :
                       row.op == ROW_REFSB ? KindRefsb : KindOther, ca, !seen_row[g]);
          seen_row[g] = 1;
        end
        if (col.op != COL_NOP) begin
          note(now, g, (col.op == COL_RD || col.op == COL_WR) ? KindAccess : KindOther,
               col.op == COL_WR ? aw : ca, !seen_col[g]);
          seen_col[g] = 1;
        end
        if (env.in_service[c] && (row.op == ROW_REFAB || row.op == ROW_REFSB)) last_refresh[g] = now;
        if (env.in_service[c] && g == 0 && row.op == ROW_REFSB && row.bank == 0 && refsb_first != now) begin
          refsb_first = now;
          refsb_firsts++;
        end
      end
    end

    if (armed) join_watch(now);
  endfunction

  // The first command other than the rebuild list's on the isolated channel is its join. From
  // then on no channel may take an ACT or column command for a rank and group before its REFab.
  local function void join_watch(longint now);
    phy_row_t row;
    phy_col_t col;
    for (int g = 0; g < 2; g++) begin
      row = env.phy_vif[chan].row[g];
      col = env.phy_vif[chan].col[g];
      if (join_at < 0 && ((row.op != ROW_NOP && row.op != ROW_PREAB) ||
                          (col.op != COL_NOP && col.op != COL_MRW && col.op != COL_MRR))) begin
        join_at = now;
        sf_tb_report::info($sformatf("channel %0d joined with %s / %s at cycle %0d", chan, row.op.name(),
                                     col.op.name(), now));
        if (check_join_retire && retired_by(now) > now) begin
          join_early++;
          sf_tb_report::error($sformatf("join of channel %0d reached the PHY at cycle %0d, a command issued before it retires at %0d",
                                        chan, now, retired_by(now)));
        end
        if (!kill_issued[chan]) begin
          env.in_service[chan] = 1;
          env.ras.rebuild_join(chan);
        end
      end
    end

    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        row = env.phy_vif[c].row[g];
        col = env.phy_vif[c].col[g];
        if (row.op == ROW_REFAB) refab_got[c][g][row.rank] = 1;
        if (join_at < 0) continue;
        if (row.op == ROW_ACT && !refab_got[c][g][row.rank]) unrefreshed_command(c, g, row.op.name(), int'(row.rank));
        if ((col.op == COL_RD || col.op == COL_WR) && !refab_got[c][g][col.rank])
          unrefreshed_command(c, g, col.op.name(), int'(col.rank));
      end
    end
  endfunction

  local function void unrefreshed_command(int c, int g, string what, int rank);
    unrefreshed++;
    if (unrefreshed <= 4)
      sf_tb_report::error($sformatf("channel %0d%s got %s to rank %0d at cycle %0d, after the join of channel %0d and before its join REFab",
                                    c, g ? "B" : "A", what, rank, env.now(), chan));
  endfunction

  task start_phy_watch();
    if (monitoring) return;
    monitoring = 1;
    retire_max = 0;
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n) sample();
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Firmware steps with known timing
  // ---------------------------------------------------------------------------

  // The testbench drops the channel from its checks as the write starts
  task timed_kill(int target, longint done_at);
    env.wait_cycles(1);
    while (env.now() + chan_cmd_cycles < done_at) env.wait_cycles(1);
    kill_issued[target]     = 1;
    env.killed[target]      = 1;
    env.kill_seen           = 1;
    env.in_service[target]  = 0;
    env.ras.killed[target]  = 1;
    env.phy[target].set_checking(0);
    env.fw.set_channel_state(target, int'(CH_KILLED));
  endtask

  task measure_kill(int victim);
    longint start;
    env.wait_cycles(1);
    start = env.now();
    timed_kill(victim, 0);
    chan_cmd_cycles = int'(env.now() - start);
    sf_tb_report::info($sformatf("CHAN_CMD write takes %0d cycles", chan_cmd_cycles));
  endtask

  task measure_ctrl();
    longint start;
    env.wait_cycles(1);
    start = env.now();
    env.fw.write(SF_REG_CTRL, env.fw.ctrl);
    ctrl_cycles = int'(env.now() - start);
    sf_tb_report::info($sformatf("CTRL write takes %0d cycles", ctrl_cycles));
  endtask

  // A wait for whatever the old DIMM was doing, a PREab, one MRW
  function void short_list(ref bit [63:0] entries[$]);
    timing_cfg_t t;
    int          settle;
    t      = env.tm.to_regs();
    settle = int'(t.rfc1);
    if (int'(t.xs) > settle) settle = int'(t.xs);
    if (int'(t.wr) > settle) settle = int'(t.wr);
    entries.delete();
    entries.push_back(sf_firmware::init_entry(0, 0, 0, 0, settle + 2));
    entries.push_back(sf_firmware::init_entry(4, 0, 0, 0, int'(t.rp) + 1));
    entries.push_back(sf_firmware::init_entry(16 + 4, 0, env.fw.mr_addr[0], env.fw.mr_data[0], int'(t.mrw) + 1));
  endfunction

  // Loads the list and writes REBUILD_START; returns the cycle the start write completed
  task start_short(int victim, int share, output longint started);
    bit [63:0] entries[$];
    short_list(entries);
    foreach (entries[i]) begin
      env.fw.write(SF_REG_INIT_BASE + 8 * i, entries[i][31:0]);
      env.fw.write(SF_REG_INIT_BASE + 8 * i + 4, entries[i][63:32]);
    end
    env.fw.write(SF_REG_INIT_LEN, entries.size());
    env.fw.write(SF_REG_REBUILD_CTRL, sf_firmware::field(victim, SF_REG_REBUILD_CTRL_CHAN_LSB) |
                                      sf_firmware::field(share, SF_REG_REBUILD_CTRL_SHARE_LSB));
    clear_log_and_irq();
    replace_dimms(victim, 0);
    env.phy[victim].set_checking(1);
    chan        = victim;
    join_at     = -1;
    refab_got   = '{default: 0};
    kill_issued = '{default: 0};
    arm_time    = env.now();
    armed       = 1;
    env.fw.write(SF_REG_CTRL, env.fw.ctrl | sf_firmware::field(1, SF_REG_CTRL_REBUILD_START_LSB));
    started    = env.now();
    start_time = started;
  endtask

  // Same point of the refresh interval for every rebuild, so refreshes never meet the join
  task align(int phase);
    longint refi;
    refi = longint'(env.tm.to_regs().refi);
    env.wait_cycles(1);
    while ((env.now() - refresh.enable_time) % refi != phase) env.wait_cycles(1);
  endtask

  // ---------------------------------------------------------------------------
  // Outcome of one rebuild
  // ---------------------------------------------------------------------------

  task wait_not_busy(int limit, string what, output bit ok);
    bit [31:0] status;
    longint    start;
    start = env.now();
    ok    = 0;
    while (env.now() - start < limit) begin
      env.fw.read(SF_REG_STATUS, status);
      if (!status[SF_REG_STATUS_REBUILD_BUSY_LSB]) begin
        ok = 1;
        if (status[SF_REG_STATUS_REBUILD_DONE_LSB])
          sf_tb_report::error($sformatf("%s: REBUILD_DONE set after a stopped rebuild (STATUS %02h)", what, status));
        return;
      end
      env.wait_cycles(16);
    end
    sf_tb_report::error($sformatf("%s: REBUILD_BUSY still set %0d cycles after the kill", what, limit));
  endtask

  // One ERR_REBUILD entry with DEV 1 for the rebuilt channel, and IRQ_STATUS.REBUILD
  task check_stop_log(string what);
    bit [31:0] info;
    bit [31:0] irq;
    bit [31:0] log_status;
    int        found;
    env.fw.read(SF_REG_IRQ_STATUS, irq);
    if (!irq[SF_REG_IRQ_STATUS_REBUILD_LSB])
      sf_tb_report::error($sformatf("%s: IRQ_STATUS %03h, REBUILD expected", what, irq));
    env.fw.read(SF_REG_LOG_STATUS, log_status);
    found = 0;
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.read(SF_REG_LOG_INFO, info);
      if (!info[31]) break;
      if (info[10:8] == 3'(ERR_REBUILD)) begin
        found++;
        if (info[3:1] != 3'(chan) || info[7:4] != 4'd1)
          sf_tb_report::error($sformatf("%s: rebuild log entry LOG_INFO %08h, channel %0d and DEV 1 expected", what,
                                        info, chan));
      end
      env.fw.write(SF_REG_LOG_POP, 1);
    end
    if (found != 1)
      sf_tb_report::error($sformatf("%s: %0d ERR_REBUILD entries (OVERFLOW %0d), one expected", what, found,
                                    log_status[31:16]));
  endtask

  // Pool reads complete within a bound, and refresh reaches the channels in service
  task check_service(string what);
    sf_axi_txn reads[$];
    longint    since;
    longint    refi;
    since = env.now();
    refi  = longint'(env.tm.to_regs().refi);
    for (int i = 0; i < 8; i++) reads.push_back(env.read_line(i % 4, pool[i], random_id()));
    foreach (reads[i]) begin
      longint waited;
      waited = 0;
      while (!reads[i].done && waited < 4000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (!reads[i].done) sf_tb_report::fail($sformatf("%s: host read of line %0h unanswered after 4000 cycles", what,
                                                       reads[i].line));
    end
    while ((last_refresh[0] < since || last_refresh[1] < since) && env.now() - since < 2 * refi + 400)
      env.wait_cycles(8);
    if (last_refresh[0] < since || last_refresh[1] < since)
      sf_tb_report::error($sformatf("%s: no refresh on a channel in service for %0d cycles", what, env.now() - since));
  endtask

  task check_states(string what, int victim, int expect_victim, int other);
    bit [31:0] state;
    env.fw.read(SF_REG_CHAN_STATE, state);
    for (int c = 0; c < 5; c++) begin
      int expected;
      expected = (c == victim) ? expect_victim : (c == other) ? int'(CH_KILLED) : int'(CH_HEALTHY);
      if (int'(state[2 * c +: 2]) != expected)
        sf_tb_report::error($sformatf("%s: CHAN_STATE %03h, channel %0d reads %0d, %0d expected", what, state, c,
                                      state[2 * c +: 2], expected));
    end
  endtask

  // Boots after a reset with the rebuilt channel killed before ENABLE, and writes the pool again
  task reboot(int victim);
    env.reset_pulse(8);
    env.forget_channel_states();
    env.ras.rebuild_end();
    armed = 0;
    env.fw.ctrl = 0;
    env.fw.program_core();
    env.fw.run_init();
    env.kill_channel(victim);
    env.fw.enable();
    watch_refresh();
    last_refresh = '{-1, -1};
    prefill();
  endtask
endclass

// Firmware kills the rebuilt channel at every cycle around the join
class test_rebuild_join_kill_own extends sf_join_test_base;
  int lead = 14;
  int lag  = 6;

  function new();
    super.new("test_rebuild_join_kill_own");
    watchdog = 800000;
  endfunction

  // Undisturbed rebuild, stopped by a kill after the join; returns the join's offset
  task measure_join(int victim, output int offset);
    longint started;
    bit     ok;
    align(400);
    start_short(victim, 64, started);
    while (join_at < 0 && env.now() - started < 4000) env.wait_cycles(1);
    if (join_at < 0) sf_tb_report::fail($sformatf("channel %0d did not join within 4000 cycles", victim));
    offset = int'(join_at - started);
    sf_tb_report::info($sformatf("channel %0d: join REFab %0d cycles after the REBUILD_START write", victim, offset));
    if (unrefreshed != 0 || !refab_got[victim][0][0] || !refab_got[victim][1][0])
      sf_tb_report::error($sformatf("undisturbed join of channel %0d without its REFabs", victim));
    env.wait_cycles(64);
    timed_kill(victim, 0);
    env.ras.rebuild_end();
    wait_not_busy(4000, "undisturbed join", ok);
    armed = 0;
    check_stop_log("undisturbed join");
    check_states("undisturbed join", victim, int'(CH_KILLED), -1);
  endtask

  task body();
    int     join_offset;
    longint started;
    int     errors_before;
    int     violations_before;
    string  failed;
    bit     ok;

    boot();
    start_phy_watch();
    make_pool(16);
    prefill();
    measure_kill(1);
    failed = "";

    for (int victim = 1; victim <= 2; victim++) begin
      if (victim != 1) reboot(victim);
      env.wait_cycles(4 * env.fw.alert_window);
      measure_join(victim, join_offset);

      for (int offset = join_offset - lead; offset <= join_offset + lag; offset++) begin
        string what;
        what              = $sformatf("channel %0d killed %0d cycles after the start (join at %0d)", victim, offset,
                                      join_offset);
        errors_before     = sf_tb_report::errors;
        violations_before = env.counted_violations();
        align(400);
        start_short(victim, 64, started);
        timed_kill(victim, started + offset);
        sf_tb_report::info($sformatf("%s: CHAN_CMD write completed %0d cycles after the start", what,
                                     env.now() - started));
        if (join_at >= 0) env.ras.rebuild_end();
        wait_not_busy(4000, what, ok);
        armed = 0;

        // A hung block is reset so the sweep goes on
        if (!ok) begin
          failed = {failed, $sformatf(" %0d/%0d", victim, offset)};
          reboot(victim);
          continue;
        end
        check_stop_log(what);
        check_states(what, victim, int'(CH_KILLED), -1);
        check_service(what);
        if (env.counted_violations() != violations_before)
          sf_tb_report::error($sformatf("%s: %0d DIMM violations", what, env.counted_violations() - violations_before));
        if (sf_tb_report::errors != errors_before) failed = {failed, $sformatf(" %0d/%0d", victim, offset)};
      end
    end
    if (failed != "") sf_tb_report::info({"kill offsets that failed (channel/offset):", failed});
  endtask
endclass

// Firmware kills another channel at every cycle around the join
class test_rebuild_join_kill_other extends sf_join_test_base;
  int lead = 14;
  int lag  = 6;
  int pairs[3][2] = '{'{2, 3}, '{1, 4}, '{4, 0}};

  function new();
    super.new("test_rebuild_join_kill_other");
    watchdog = 3000000;
  endfunction

  task body();
    int        join_offset;
    longint    started;
    int        errors_before;
    int        violations_before;
    string     failed;
    bit        ok;
    bit [31:0] state;
    bit [31:0] pos[2];
    bit [31:0] later[2];

    boot();
    start_phy_watch();
    make_pool(16);
    prefill();
    measure_kill(pairs[0][0]);
    failed = "";

    foreach (pairs[p]) begin
      int victim;
      int other;
      victim = pairs[p][0];
      other  = pairs[p][1];
      if (p != 0) reboot(victim);
      env.wait_cycles(4 * env.fw.alert_window);

      // Undisturbed join first, stopped by a kill of the rebuilt channel
      align(400);
      start_short(victim, 64, started);
      while (join_at < 0 && env.now() - started < 4000) env.wait_cycles(1);
      if (join_at < 0) sf_tb_report::fail($sformatf("channel %0d did not join within 4000 cycles", victim));
      join_offset = int'(join_at - started);
      sf_tb_report::info($sformatf("channel %0d: join REFab %0d cycles after the REBUILD_START write", victim,
                                   join_offset));
      env.wait_cycles(64);
      timed_kill(victim, 0);
      env.ras.rebuild_end();
      wait_not_busy(4000, "undisturbed join", ok);
      armed = 0;
      check_stop_log("undisturbed join");

      for (int offset = join_offset - lead; offset <= join_offset + lag; offset++) begin
        string what;
        bit    joined_here;
        what              = $sformatf("channel %0d rebuilt, channel %0d killed %0d cycles after the start (join at %0d)",
                                      victim, other, offset, join_offset);
        errors_before     = sf_tb_report::errors;
        violations_before = env.counted_violations();
        align(400);
        start_short(victim, 64, started);
        timed_kill(other, started + offset);
        sf_tb_report::info($sformatf("%s: CHAN_CMD write completed %0d cycles after the start", what,
                                     env.now() - started));
        wait_not_busy(4000, what, ok);
        if (!ok) begin
          failed = {failed, $sformatf(" %0d-%0d/%0d", victim, other, offset)};
          armed  = 0;
          reboot(victim);
          continue;
        end
        env.wait_cycles(64);
        joined_here = (join_at >= 0);
        check_stop_log(what);

        // Either the kill came before the join acknowledge and the rebuilt channel is KILLED
        // again and got nothing, or the join completed on every channel in service
        env.fw.read(SF_REG_CHAN_STATE, state);
        if (state[2 * victim +: 2] == 2'(CH_REBUILDING)) begin
          check_states(what, victim, int'(CH_REBUILDING), other);
          for (int c = 0; c < 5; c++) begin
            if (c == other) continue;
            for (int g = 0; g < 2; g++)
              for (int r = 0; r < env.map.ranks(); r++)
                if (!refab_got[c][g][r])
                  sf_tb_report::error($sformatf("%s: channel %0d%s in service without the join REFab of rank %0d",
                                                what, c, g ? "B" : "A", r));
          end
          env.fw.read_walk(pos);
          env.wait_cycles(2000);
          env.fw.read_walk(later);
          if (pos != '{0, 0} || later != '{0, 0})
            sf_tb_report::error($sformatf("%s: watermarks %08h %08h, then %08h %08h, frozen at zero expected", what,
                                          pos[0], pos[1], later[0], later[1]));
          env.ras.walk_frozen('{0, 0}, env.now());
        end else begin
          check_states(what, victim, int'(CH_KILLED), other);
          if (joined_here)
            sf_tb_report::error($sformatf("%s: channel %0d is KILLED again but took commands from its join on at cycle %0d",
                                          what, victim, join_at));
          env.ras.rebuild_end();
          env.ras.killed[victim] = 1;
          env.phy[victim].set_checking(0);
        end
        armed = 0;

        // Two channels out: every read is UE, and the scoreboard expects that
        check_service(what);
        if (env.counted_violations() != violations_before)
          sf_tb_report::error($sformatf("%s: %0d DIMM violations", what, env.counted_violations() - violations_before));
        if (sf_tb_report::errors != errors_before) failed = {failed, $sformatf(" %0d-%0d/%0d", victim, other, offset)};
        reboot(victim);
        env.wait_cycles(4 * env.fw.alert_window);
      end
    end
    if (failed != "") sf_tb_report::info({"kill offsets that failed (rebuilt-killed/offset):", failed});
  endtask
endclass

// STATUS.COMMIT_PENDING and the join against the retirement of every command issued before them
class test_commit_retire extends sf_join_test_base;
  int span = 25;
  int late_clears;
  int early_resumes;

  function new();
    super.new("test_commit_retire");
    watchdog = 1500000;
  endfunction

  // Polls STATUS after a commit that completed at done; a clear read that completes before the
  // retirement of a command issued before the commit is an error
  task commit_outcome(longint done, longint must_retire, string what, output longint cleared);
    bit [31:0] status;
    cleared = -1;
    for (int i = 0; i < 400; i++) begin
      env.fw.read(SF_REG_STATUS, status);
      if (status[SF_REG_STATUS_COMMIT_PENDING_LSB]) continue;
      cleared = env.now();
      if (cleared < must_retire) begin
        late_clears++;
        sf_tb_report::error($sformatf("%s: COMMIT_PENDING read clear at cycle %0d, commit write at %0d, a command issued before it retires at %0d",
                                      what, cleared, done, must_retire));
      end
      return;
    end
    sf_tb_report::error($sformatf("%s: COMMIT_PENDING still set after 400 reads", what));
  endtask

  task commit_at(longint done_at, output longint done);
    while (env.now() + ctrl_cycles < done_at) env.wait_cycles(1);
    env.fw.write(SF_REG_CTRL, env.fw.ctrl | sf_firmware::field(1, SF_REG_CTRL_COMMIT_LSB));
    done = env.now();
  endtask

  // Next REFsb of bank index 0 in group 0
  task next_refsb(output longint stamp);
    int count;
    count = refsb_firsts;
    while (refsb_firsts == count) env.wait_cycles(1);
    stamp = refsb_first;
  endtask

  // Commits landing 0 to span cycles after a REFsb of an idle block. In an idle block every
  // refresh is pulled in at the same point of its interval, so the next set is predicted from
  // the last one.
  task idle_sweep();
    bit     covered[int];
    int     correction;
    longint refi;
    longint phase;
    longint target;
    longint stamp;
    longint done;
    longint cleared;
    int     seen;

    refi = longint'(env.tm.to_regs().refi);
    next_refsb(stamp);
    phase = (stamp - refresh.enable_time) % refi;
    sf_tb_report::info($sformatf("idle REFsb sets start %0d cycles into each refresh interval", phase));

    correction = 0;
    for (int offset = 0; offset <= span; offset++) begin
      for (int attempt = 0; attempt < 4 && !covered.exists(offset); attempt++) begin
        target = refresh.enable_time + ((env.now() - refresh.enable_time) / refi + 1) * refi + phase;
        env.wait_cycles(1);
        commit_at(target + offset + correction, done);
        stamp = refsb_first;
        seen  = int'(done - stamp);
        commit_outcome(done, retired_by(done), $sformatf("idle commit %0d cycles after a REFsb", seen), cleared);
        if (stamp > target - 8 && seen >= 0 && seen <= span) covered[seen] = 1;
        if (stamp > target - 8 && seen != offset) correction += offset - seen;
        env.wait_cycles(64);
      end
    end
    for (int offset = 0; offset <= span; offset++)
      if (!covered.exists(offset))
        sf_tb_report::error($sformatf("no idle commit landed %0d cycles after a REFsb", offset));
    sf_tb_report::info($sformatf("idle commits covered %0d of %0d offsets after a REFsb", covered.size(), span + 1));
  endtask

  // Commits under traffic. The groups take no ACT or column command from a few cycles after
  // the commit until they resume, so the first one after that marks the resume. The quiesce
  // PREabs come before it and must have retired by then.
  task traffic_commits(int count);
    longint done;
    longint cleared;
    longint close;
    longint resume;
    longint must;
    int     preabs;
    write_pct = 40;
    set_backpressure(100, 0);
    depth = 24;
    traffic_background(100000000);
    env.wait_cycles(2000);
    for (int i = 0; i < count; i++) begin
      env.wait_cycles(200 + int'($urandom % 600));
      commit_at(env.now() + ctrl_cycles, done);
      commit_outcome(done, retired_by(done), $sformatf("commit %0d under traffic", i), cleared);
      env.wait_cycles(64);

      resume = -1;
      foreach (cmd_stamp[k]) begin
        if (cmd_stamp[k] <= done + 8 || cmd_kind[k] != KindAccess) continue;
        resume = cmd_stamp[k];
        break;
      end
      close  = done - 1;
      preabs = 0;
      foreach (cmd_stamp[k]) begin
        if (cmd_stamp[k] < done || (resume >= 0 && cmd_stamp[k] >= resume)) continue;
        if (cmd_stamp[k] > done + 8 && (cmd_kind[k] != KindPreab || cmd_stamp[k] > done + 40)) continue;
        if (cmd_kind[k] == KindPreab) preabs++;
        if (cmd_stamp[k] > close) close = cmd_stamp[k];
      end
      must = retired_by(close + 1);
      if (resume >= 0 && resume < must) begin
        early_resumes++;
        sf_tb_report::error($sformatf("commit %0d under traffic: groups resumed at cycle %0d, the quiesce closed at %0d and its commands retire at %0d",
                                      i, resume, close, must));
      end
      sf_tb_report::info($sformatf("commit %0d under traffic: write at %0d, %0d PREabs, close at %0d, retired by %0d, clear read at %0d, resume at %0d",
                                   i, done, preabs, close, must, cleared, resume));
    end
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain();
  endtask

  // Joins idle and under traffic; the join watch checks the retirement
  task joins(int count);
    longint started;
    bit     ok;
    int     victim;
    victim = 1 + int'($urandom % 3);
    timed_kill(victim, 0);
    env.wait_cycles(4 * env.fw.alert_window);
    for (int i = 0; i < count; i++) begin
      if (i >= count / 2 && traffic_running == 0) begin
        write_pct = 50;
        set_backpressure(100, 0);
        traffic_background(100000000);
        env.wait_cycles(1000);
      end
      start_short(victim, 64, started);
      while (join_at < 0 && env.now() - started < 20000) env.wait_cycles(1);
      if (join_at < 0) sf_tb_report::fail($sformatf("channel %0d did not join within 20000 cycles", victim));
      env.wait_cycles(32 + int'($urandom % 64));
      timed_kill(victim, 0);
      env.ras.rebuild_end();
      wait_not_busy(20000, "join", ok);
      armed = 0;
    end
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain();
  endtask

  task body();
    boot();
    start_phy_watch();
    check_join_retire = 1;
    make_pool(64);
    prefill();
    measure_ctrl();
    env.wait_cycles(4000);
    idle_sweep();
    traffic_commits(40);
    joins(8);
    sf_tb_report::info($sformatf("%0d early COMMIT_PENDING clears, %0d early resumes, %0d early joins", late_clears,
                                 early_resumes, join_early));
  endtask
endclass

function automatic sf_test_base sf_test_create_join(string name);
  test_rebuild_join_kill_own   kill_own;
  test_rebuild_join_kill_other kill_other;
  test_commit_retire           commit_retire;
  case (name)
    "test_rebuild_join_kill_own":   begin kill_own = new(); return kill_own; end
    "test_rebuild_join_kill_other": begin kill_other = new(); return kill_other; end
    "test_commit_retire":           begin commit_retire = new(); return commit_retire; end
    default: return null;
  endcase
endfunction
