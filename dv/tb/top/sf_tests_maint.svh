// Maintenance steps at their limits: the last write-back of a walk, steps in flight at a second
// kill, a UE line under the walk and write-backs held across self-refresh

// Line of a column command on the PHY, with its row from the DIMM's open row
function automatic bit [39:0] sf_col_line(sf_tb_env env, int chan, int group, phy_col_t col);
  dram_addr_t addr;
  addr      = '0;
  addr.rank = col.rank;
  addr.bg   = col.bg;
  addr.bank = col.bank;
  addr.col  = col.col;
  addr.row  = RowWidth'(env.phy[chan].dimm[group].bank_row[col.rank][col.bg][col.bank]);
  return env.map.encode(1'(group), addr);
endfunction

// A write-CRC error on the last write-back of each group's walk. The age cap starts the walk's
// last batch, and the alert comes after the group has gone back to reads, so only the retry
// rule (a returned write-back waits for the next batch or one age cap) sends it again. Odd
// seeds keep the hosts idle on the smallest population, one bank per rank. Even seeds keep
// them reading on two bank groups of two banks, so that a host read of another bank can go out
// between the last write-back and its alert.
class test_ms2_last_writeback extends test_rebuild_full;
  bit     readers;
  bit     watching_writes;
  bit     written[2][longint];
  longint aimed_time[2]  = '{-1, -1};
  longint aimed_index[2] = '{-1, -1};
  int     aimed_chan[2]  = '{-1, -1};
  longint resent_time[2] = '{-1, -1};
  longint alert_time[2]  = '{-1, -1};
  int     reads_between[2];
  longint next_read[2]   = '{-1, -1};
  int     line_writes[2];

  // Aimed WR and the first RD after it, for their banks
  phy_col_t aimed_col[2];
  phy_col_t next_col[2];

  // Alert pulses driven by the test, per channel
  int     pulse_length;
  longint raised_time[2] = '{-1, -1};
  bit     raised_on_read[2];
  longint pulse_until[5] = '{-1, -1, -1, -1, -1};

  function new();
    super.new();
    name          = "test_ms2_last_writeback";
    full_row_bits = 0;
    watchdog      = 400000;
  endfunction

  // The DIMM drops the aimed write data without a pulse of its own, and the test raises the
  // alert itself: one cycle after the first RD of the group that follows the WR, or at the last
  // cycle that ALERT_WINDOW allows when no RD comes before it. With WRDATA_LAT 19 and
  // ALERT_WINDOW 32 that is an L_CRC of at most 12, as the DIMM models use.
  function void configure();
    super.configure();
    readers                  = !env.seed[0];
    env.dcfg.bg_log2         = readers ? 1 : 0;
    env.dcfg.bank_log2       = readers ? 1 : 0;
    env.dcfg.wrdata_lat      = 19;
    env.fw.alert_window      = 32;
    env.dcfg.crc_alert_delay = 12;
    pulse_length             = 1 + int'($urandom % 12);
    env.dcfg.crc_alert_pulse = 0;
    env.map.set_layout(env.dcfg.pop(), 0);
  endfunction

  function string hosts();
    string text;
    if (readers) text = "reading only";
    else text = "idle";
    return text;
  endfunction

  local function void raise_alert(int group, bit on_read);
    int chan;
    chan                  = aimed_chan[group];
    raised_time[group]    = env.now();
    raised_on_read[group] = on_read;
    if (env.now() + pulse_length > pulse_until[chan]) pulse_until[chan] = env.now() + pulse_length;
    env.phy[chan].stuck_alert = 1;
    sf_tb_report::info($sformatf("write-CRC alert of group %0d raised on channel %0d %0d cycles after its WR, %s",
                                 group, chan, env.now() - aimed_time[group],
                                 on_read ? "one cycle after the first RD" : "at the end of the alert window"));
  endfunction

  // Every WR is a walk write-back, since the hosts write nothing during the walk. The first WR
  // of the one line still unwritten in a group is the walk's last write-back. Every RD after
  // it is a host read, because the walk has read all its lines by then.
  local function void watch_writes();
    int        ref_chan;
    bit        alert;
    phy_col_t  col;
    bit [39:0] line;
    int        group;
    longint    index;
    ref_chan = reference_channel(-1);
    if (ref_chan < 0) return;

    // Test pulses end
    for (int c = 0; c < 5; c++) begin
      if (pulse_until[c] >= 0 && env.now() >= pulse_until[c]) begin
        env.phy[c].stuck_alert = 0;
        pulse_until[c]         = -1;
      end
    end

    // Aimed alerts rise after the first RD, or at the end of the window
    for (int g = 0; g < 2; g++) begin
      if (aimed_time[g] < 0 || raised_time[g] >= 0) continue;
      if (next_read[g] >= 0 && env.now() <= aimed_time[g] + longint'(env.fw.alert_window)) raise_alert(g, 1);
      else if (env.now() >= aimed_time[g] + longint'(env.fw.alert_window)) raise_alert(g, 0);
    end

    alert = 0;
    for (int c = 0; c < 5; c++) if (env.in_service[c] && env.phy_vif[c].alert) alert = 1;
    for (int g = 0; g < 2; g++) begin
      if (aimed_time[g] >= 0 && alert_time[g] < 0 && alert) alert_time[g] = env.now();
      col = env.phy_vif[ref_chan].col[g];
      if (col.op == COL_RD && aimed_time[g] >= 0 && alert_time[g] < 0) reads_between[g]++;
      if (col.op == COL_RD && aimed_time[g] >= 0 && next_read[g] < 0) begin
        next_read[g] = env.now();
        next_col[g]  = col;
      end
      if (col.op != COL_WR) continue;
      line  = sf_col_line(env, ref_chan, g, col);
      index = line_index(line, group);
      if (index == aimed_index[g]) begin
        line_writes[g]++;
        if (resent_time[g] < 0) resent_time[g] = env.now();
        continue;
      end
      if (written[g].exists(index)) continue;
      if (longint'(written[g].size()) == group_lines() - 1 && aimed_time[g] < 0) begin
        aimed_chan[g]  = random_channel();
        aimed_time[g]  = env.now();
        aimed_index[g] = index;
        aimed_col[g]   = col;
        line_writes[g] = 1;
        env.phy[aimed_chan[g]].dimm[g].inject_write_crc();
        sf_tb_report::info($sformatf("write-CRC error aimed at group %0d's last walk write-back (line %0d) on channel %0d",
                                     g, index, aimed_chan[g]));
      end
      written[g][index] = 1;
    end
  endfunction

  task body();
    int     victim;
    longint limit;
    longint walk_start;
    int     crc_before;

    // Host writes land before the walk, so that every WR during it is a walk write-back
    boot();
    make_pool(96);
    prefill();
    settle();
    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    check_values = 0;
    poll_gap     = 64;

    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (watching_writes && env.sys.rst_n) watch_writes();
      end
    join_none

    if (readers) begin
      write_pct = 0;
      set_backpressure(100, 0);
      depth    = 40;
      id_count = 64;
      traffic_background(100000000);
    end

    // A whole walk at SHARE 64 takes group_lines() / 0.25 cycles, and the tail at most two
    // age caps and a retry more
    crc_before = alert_count(1);
    limit = 8 * group_lines() + 4 * longint'(env.fw.age_cap) + 8 * longint'(env.fw.alert_window) + 4000;
    begin_rebuild(victim, 64);
    watching_writes = 1;
    wait_join();
    walk_start = env.now();
    wait_end(int'(limit), "MS-2 walk with a write-CRC error on its last write-back", 64);
    watching_writes = 0;
    if (readers) begin
      stop_traffic = 1;
      wait_traffic();
      stop_traffic = 0;
    end

    for (int g = 0; g < 2; g++) begin
      $display("MS-2 hosts %s, group %0d: last write-back (line %0d) sent %0d cycles after the join with a write-CRC error on channel %0d, alert raised %0d cycles later (%s, window %0d) and seen %0d cycles later with %0d RDs in between, next RD %0d cycles after the WR, sent %0d times, the walk ended %0d cycles after it",
               hosts(), g, aimed_index[g], aimed_time[g] - walk_start, aimed_chan[g],
               (raised_time[g] >= 0) ? raised_time[g] - aimed_time[g] : -1,
               raised_on_read[g] ? "after the first RD" : "no RD within the window", env.fw.alert_window,
               (alert_time[g] >= 0) ? alert_time[g] - aimed_time[g] : -1, reads_between[g],
               (next_read[g] >= 0) ? next_read[g] - aimed_time[g] : -1, line_writes[g], end_time - aimed_time[g]);
      if (aimed_time[g] >= 0 && next_read[g] >= 0)
        $display("MS-2 group %0d: the last write-back went to bank group %0d bank %0d, the next RD to bank group %0d bank %0d",
                 g, aimed_col[g].bg, aimed_col[g].bank, next_col[g].bg, next_col[g].bank);
      if (aimed_time[g] < 0)
        sf_tb_report::error($sformatf("group %0d: the walk's last write-back was never seen, so no error was aimed", g));
      else if (line_writes[g] < 2)
        sf_tb_report::error($sformatf("group %0d: the last write-back, returned by the retry, was not sent again", g));
      if (readers && aimed_time[g] >= 0 && reads_between[g] == 0)
        sf_tb_report::error($sformatf("group %0d: no host RD between the last write-back and its alert, so the alert did not meet the group back in read mode",
                                      g));
    end
    if (alert_count(1) - crc_before < 2)
      sf_tb_report::error($sformatf("%0d write-CRC errors raised, 2 aimed", alert_count(1) - crc_before));

    check_end(1, int'(CH_HEALTHY), 0);
    env.fw.read_walk(walk);
    if (walk[0] != '1 || walk[1] != '1)
      sf_tb_report::error($sformatf("WALK_POS reads %08h and %08h after the rebuild completed", walk[0], walk[1]));
    env.killed[victim] = 0;
    env.ras.rebuild_end();
    stop_background();
    report_walk("MS-2 last write-back");
    settle();
    check_every_line();
    write_pct = 0;
    read_back("after the walk");
  endtask
endclass

// MS-3: a second channel killed by firmware while the walk at SHARE 64 has steps in flight under
// host traffic on other lines. Every walk step that sent its RD ends with a WR, the rebuild
// stops with its watermark frozen, both groups go idle, patrol and demand scrub then run and
// write back, and lines at or above the watermark read SLVERR.
class test_ms3_second_kill extends sf_rebuild_test_base;
  localparam longint Span = 2048;

  bit     target[bit [39:0]];
  bit     counting;
  longint read_at[bit [39:0]];
  longint write_at[bit [39:0]];

  function new();
    super.new("test_ms3_second_kill");
    watchdog = 800000;
  endfunction

  // Hosts never touch the walked lines, so every RD and WR of one is the walk's own
  local function void watch_steps();
    int        ref_chan;
    phy_col_t  col;
    bit [39:0] line;
    ref_chan = reference_channel(chan);
    if (ref_chan < 0) return;
    for (int g = 0; g < 2; g++) begin
      col = env.phy_vif[ref_chan].col[g];
      if (col.op != COL_RD && col.op != COL_WR) continue;
      line = sf_col_line(env, ref_chan, g, col);
      if (!target.exists(line)) continue;
      if (col.op == COL_RD && !read_at.exists(line)) read_at[line] = env.now();
      if (col.op == COL_WR && !write_at.exists(line)) write_at[line] = env.now();
    end
  endfunction

  function int in_flight(int group);
    int        count;
    bit [39:0] line;
    int        line_group;
    count = 0;
    foreach (read_at[l]) begin
      line = l;
      void'(line_index(line, line_group));
      if (line_group == group && !write_at.exists(line)) count++;
    end
    return count;
  endfunction

  task read_counter(int unsigned addr, output longint count);
    bit [31:0] value;
    env.fw.read(addr, value);
    count = longint'(value);
  endtask

  task body();
    int        victim;
    int        second;
    int        healthy;
    int        flight[2];
    int        unfinished;
    bit [31:0] at_kill[2];
    bit [31:0] frozen[2];
    bit [31:0] again[2];
    bit [31:0] state;
    bit [39:0] others[$];
    bit [39:0] below[$];
    bit [39:0] above[$];
    sf_axi_txn reads[$];
    sf_axi_txn writes[$];
    longint    steps[2];
    longint    scrub_writes[3];
    longint    queued[2];
    longint    start;
    int        above_ue;

    boot();
    fill_walk_region(Span);
    for (longint i = 0; i < Span; i++) for (int g = 0; g < 2; g++) target[walk_line(g, i)] = 1;
    make_pool(512);
    foreach (pool[i]) if (!target.exists(pool[i])) others.push_back(pool[i]);
    pool = others;
    prefill();

    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 1);
    clear_log_and_irq();
    check_values = 0;
    poll_gap     = 64;

    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (counting && env.sys.rst_n) watch_steps();
      end
    join_none

    // Host reads and writes of other lines keep write batches and read phases going
    set_backpressure(100, 0);
    depth     = 64;
    id_count  = 32;
    write_pct = 40;
    traffic_background(100000000);
    counting = 1;
    begin_rebuild(victim, 64);
    wait_join();
    wait_walk(Span / 4 + longint'($urandom % (Span / 4)), 100000, "MS-3 walk before the second kill");

    // Lines the walk reads from here on read UE and are written back as poison
    second   = random_channel(victim);
    at_kill  = walk;
    flight[0] = in_flight(0);
    flight[1] = in_flight(1);
    for (int g = 0; g < 2; g++)
      for (longint i = walk_index(at_kill[g]); i < Span; i++) env.sb.allow_loss(walk_line(g, i), env.now());
    env.kill_channel(second);
    sf_tb_report::info($sformatf("channel %0d killed by firmware with the walk at %0d and %0d (polled), %0d and %0d walk steps between RD and WR",
                                 second, walk_index(at_kill[0]), walk_index(at_kill[1]), flight[0], flight[1]));
    if (flight[0] == 0 || flight[1] == 0)
      sf_tb_report::error("no walk step in flight in some group at the second kill, so the case was not reached");
    wait_end(40000, "MS-3 second kill");
    counting = 0;
    stop_background();
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain(100000);

    // Every walk step that sent its RD has ended with its WR
    unfinished = 0;
    foreach (read_at[l]) if (!write_at.exists(l)) unfinished++;
    $display("MS-3 second kill: %0d walk RDs and %0d walk WRs seen, %0d steps in flight at the kill, %0d never written back",
             read_at.size(), write_at.size(), flight[0] + flight[1], unfinished);
    if (unfinished != 0)
      sf_tb_report::error($sformatf("%0d walk steps sent their RD and never their WR", unfinished));

    // Stopped rebuild: frozen watermark, REBUILD_BUSY and DONE clear, both groups idle
    env.fw.read_walk(frozen);
    env.wait_cycles(2000);
    env.fw.read_walk(again);
    if (again != frozen)
      sf_tb_report::error($sformatf("watermark moved after the walk stopped: %08h %08h to %08h %08h", frozen[0],
                                    frozen[1], again[0], again[1]));
    walk = frozen;
    env.ras.walk_frozen(frozen, env.now());
    check_end(0, int'(CH_REBUILDING), 1);
    env.fw.read(SF_REG_CHAN_STATE, state);
    if (state[2 * second +: 2] != 2'(CH_KILLED))
      sf_tb_report::error($sformatf("channel %0d reads state %0d after its kill", second, state[2 * second +: 2]));
    env.fw.wait_idle();
    env.killed[victim] = 1;

    // A failed device in a channel in service, so host reads below the watermark ask for demand
    // scrubs. Patrol starts at the first line, far below the watermark.
    healthy = random_channel(victim);
    env.device_fault(-1, healthy, int'($urandom % 10), 1, 8'($urandom % 255 + 1));
    read_counter(SF_REG_PATROL_STEPS, steps[0]);
    read_counter(SF_REG_SCRUB_WRITES, scrub_writes[0]);
    env.fw.patrol          = 1;
    env.fw.patrol_interval = 8;
    env.fw.write(SF_REG_RAS_PATROL, env.fw.patrol_interval);
    env.fw.set_ras_ctrl();
    start = env.now();
    do begin
      env.wait_cycles(256);
      read_counter(SF_REG_PATROL_STEPS, steps[1]);
    end while (steps[1] - steps[0] < 64 && env.now() - start < 20000);
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    env.fw.wait_idle();
    read_counter(SF_REG_PATROL_STEPS, steps[1]);
    read_counter(SF_REG_SCRUB_WRITES, scrub_writes[1]);

    env.fw.demand = 1;
    env.fw.set_ras_ctrl();
    read_counter(SF_REG_DEMAND_QUEUED, queued[0]);
    for (longint i = 0; i < 64; i++) below.push_back(walk_line(int'(i % 2), 4 * i));
    foreach (below[i]) reads.push_back(env.read_line(i % 4, below[i], random_id()));
    env.drain();
    env.wait_cycles(2 * env.fw.age_cap + 4 * env.fw.alert_window);
    env.fw.wait_idle();
    env.fw.demand = 0;
    env.fw.set_ras_ctrl();
    read_counter(SF_REG_DEMAND_QUEUED, queued[1]);
    read_counter(SF_REG_SCRUB_WRITES, scrub_writes[2]);
    $display("MS-3 after the stop: PATROL_STEPS up by %0d and SCRUB_WRITES by %0d under patrol, DEMAND_QUEUED up by %0d and SCRUB_WRITES by %0d for %0d host reads below the watermark",
             steps[1] - steps[0], scrub_writes[1] - scrub_writes[0], queued[1] - queued[0],
             scrub_writes[2] - scrub_writes[1], below.size());
    if (steps[1] - steps[0] < 64) sf_tb_report::error("patrol did not make 64 steps after the stopped rebuild");
    if (scrub_writes[1] == scrub_writes[0]) sf_tb_report::error("no patrol write-back retired after the stopped rebuild");
    if (queued[1] == queued[0]) sf_tb_report::error("no demand scrub queued after the stopped rebuild");
    if (scrub_writes[2] == scrub_writes[1]) sf_tb_report::error("no demand scrub write-back retired after the stopped rebuild");
    foreach (reads[i])
      if (reads[i].resp != 2'b00)
        sf_tb_report::error($sformatf("line %0h, walked before the second kill, returned response %0d", reads[i].line,
                                      reads[i].resp));
    env.clear_faults();

    // At or above the frozen watermark every line reads UE, also after a host rewrite
    reads.delete();
    for (int g = 0; g < 2; g++)
      for (longint i = walk_index(frozen[g]); i < Span && i < walk_index(frozen[g]) + 48; i++) above.push_back(walk_line(g, i));
    foreach (above[i]) reads.push_back(env.read_line(i % 4, above[i], random_id()));
    for (int i = 0; i < 16 && i < above.size(); i++)
      writes.push_back(env.write_line(i % 4, above[i], random_id(), env.random_line_data()));
    env.drain();
    above_ue = 0;
    foreach (reads[i]) begin
      if (reads[i].resp == 2'b10) above_ue++;
      else sf_tb_report::error($sformatf("line %0h at or above the frozen watermark returned response %0d",
                                         reads[i].line, reads[i].resp));
    end
    reads.delete();
    for (int i = 0; i < writes.size(); i++) reads.push_back(env.read_line(i % 4, above[i], random_id()));
    env.drain();
    foreach (reads[i])
      if (reads[i].resp != 2'b10)
        sf_tb_report::error($sformatf("line %0h above the frozen watermark, rewritten after the stop, returned response %0d",
                                      reads[i].line, reads[i].resp));
    $display("MS-3 above the frozen watermark: %0d lines read SLVERR, %0d of them rewritten and still SLVERR", above_ue,
             reads.size());
    report_walk("MS-3 second kill");
  endtask
endclass

// MS-3: the walk reads a line with two failed devices in one channel other than the rebuilt one.
// It logs the line, writes it back as poison and goes on, the rebuild completes, and the line
// reads SLVERR until a host writes it. The smallest population lets the walk run to its end.
class test_ms3_walk_ue_line extends test_rebuild_full;
  function new();
    super.new();
    name          = "test_ms3_walk_ue_line";
    full_row_bits = 0;
    watchdog      = 400000;
  endfunction

  function void configure();
    super.configure();
    env.dcfg.bg_log2 = 0;
    env.map.set_layout(env.dcfg.pop(), 0);
  endfunction

  // Two devices of a stored burst with a random nonzero nibble in every beat
  function bit [639:0] two_devices(bit [639:0] burst, int dev0, int dev1);
    for (int b = 0; b < 16; b++) begin
      burst[40 * b + 4 * dev0 +: 4] ^= 4'(1 + $urandom % 15);
      burst[40 * b + 4 * dev1 +: 4] ^= 4'(1 + $urandom % 15);
    end
    return burst;
  endfunction

  task body();
    int         victim;
    int         faulty;
    bit [39:0]  damaged[$];
    bit [639:0] corrupted[$];
    bit [39:0]  line;
    bit         line_group;
    dram_addr_t addr;
    bit [639:0] seen[5];
    sf_axi_txn  reads[$];
    bit [31:0]  info;
    bit [31:0]  address;
    bit         logged[bit [32:0]];
    int         walk_ue;
    int         wrong_entries;
    int         okay;
    int         dev0;
    int         dev1;
    longint     limit;

    // The writes must have reached the DIMMs before their bursts are damaged
    boot();
    make_pool(96);
    prefill();
    settle();
    env.fw.wait_idle();
    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);

    // Eight written lines get two failed devices on one other channel
    faulty = random_channel(victim);
    foreach (pool[i]) begin
      bit taken;
      line  = pool[i];
      taken = 0;
      foreach (damaged[j]) if (damaged[j] == line) taken = 1;
      if (taken) continue;
      env.map.decode(line, line_group, addr);
      dev0 = int'($urandom % 10);
      dev1 = (dev0 + 1 + int'($urandom % 9)) % 10;
      corrupted.push_back(two_devices(env.phy[faulty].dimm[line_group].peek(32'(addr)), dev0, dev1));
      env.phy[faulty].dimm[line_group].poke(32'(addr), corrupted[$]);
      env.sb.make_ue(line);
      damaged.push_back(line);
      if (damaged.size() == 8) break;
    end
    sf_tb_report::info($sformatf("%0d lines with two failed devices on channel %0d, rebuilding channel %0d",
                                 damaged.size(), faulty, victim));
    clear_log_and_irq();

    check_values = 0;
    poll_gap     = 64;
    limit = 8 * group_lines() + 4 * longint'(env.fw.age_cap) + 4000;
    begin_rebuild(victim, 64);
    wait_join();
    wait_end(int'(limit), "MS-3 walk over UE lines", 64);
    check_end(1, int'(CH_HEALTHY), 0);
    env.killed[victim] = 0;
    env.ras.rebuild_end();
    stop_background();

    // Each damaged line logged once as UE by the walk. The entry names the lowest suspect channel,
    // and the new DIMM's garbage may make the rebuilt channel suspect as well.
    walk_ue       = 0;
    wrong_entries = 0;
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.read(SF_REG_LOG_INFO, info);
      if (!info[31]) break;
      env.fw.read(SF_REG_LOG_ADDR, address);
      if (info[10:8] == 3'(ERR_UE) && info[13:12] == 2'd3) begin
        walk_ue++;
        logged[{info[0], address}] = 1;
        if (info[3:1] != 3'(faulty) && info[3:1] != 3'(victim)) wrong_entries++;
      end
      env.fw.write(SF_REG_LOG_POP, 1);
    end
    foreach (damaged[i]) begin
      env.map.decode(damaged[i], line_group, addr);
      if (!logged.exists({line_group, 32'(addr)}))
        sf_tb_report::error($sformatf("damaged line %0h has no walk UE entry in the log", damaged[i]));
    end
    if (walk_ue != damaged.size())
      sf_tb_report::error($sformatf("%0d walk UE entries for %0d damaged lines", walk_ue, damaged.size()));
    if (wrong_entries != 0)
      sf_tb_report::error($sformatf("%0d walk UE entries name neither channel %0d nor %0d", wrong_entries, faulty,
                                    victim));

    // The poison write-back replaced the damaged burst with a whole stripe
    foreach (damaged[i]) begin
      env.map.decode(damaged[i], line_group, addr);
      stored(int'(line_group), addr, seen);
      if (seen[faulty] == corrupted[i])
        sf_tb_report::error($sformatf("line %0h: channel %0d still holds the damaged burst after the walk", damaged[i],
                                      faulty));
      if ((seen[0] ^ seen[1] ^ seen[2] ^ seen[3]) != seen[4])
        sf_tb_report::error($sformatf("line %0h: the poison write-back is not a whole stripe", damaged[i]));
    end

    // SLVERR twice, then OKAY with the new data after a host write
    for (int pass = 0; pass < 2; pass++) begin
      reads.delete();
      foreach (damaged[i]) reads.push_back(env.read_line(i % 4, damaged[i], random_id()));
      env.drain();
      okay = 0;
      foreach (reads[i]) if (reads[i].resp == 2'b00) okay++;
      if (okay != 0) sf_tb_report::error($sformatf("%0d UE lines returned OKAY after the walk, read %0d", okay, pass));
      env.wait_cycles(500);
    end
    foreach (damaged[i]) void'(env.write_line(i % 4, damaged[i], random_id(), env.random_line_data()));
    env.drain();
    reads.delete();
    foreach (damaged[i]) reads.push_back(env.read_line(i % 4, damaged[i], random_id()));
    env.drain();
    okay = 0;
    foreach (reads[i]) if (reads[i].resp == 2'b00) okay++;
    $display("MS-3 UE lines under the walk: %0d lines with two failed devices on channel %0d, %0d walk UE entries, SLVERR until rewritten, %0d of %0d OKAY after a host write",
             damaged.size(), faulty, walk_ue, okay, damaged.size());
    if (okay != damaged.size()) sf_tb_report::error("rewritten UE lines did not read back OKAY");
    report_walk("MS-3 UE lines");
    settle();
    check_every_line();
    read_back("after the walk");
  endtask
endclass

// Write-backs of patrol steps held in the step table across a self-refresh of more than 65,536
// cycles. Their age must saturate, so after SRX they go out at once as write-backs past the age
// cap, not one AGE_CAP later as if they had just arrived. Patrol walks rank 0 while the hosts
// read rank 1 without a pause, because a group with nothing else to do sends its write-backs at
// once, and rank 0 alone goes into self-refresh.
class test_wb_age_self_refresh extends sf_rebuild_test_base;
  localparam longint Span    = 64;
  localparam longint AgeWrap = 65536;

  bit     watching;
  bit     target[bit [39:0]];
  longint read_at[bit [39:0]];
  longint write_at[bit [39:0]];
  int     write_count[bit [39:0]];
  longint sre_at[2] = '{-1, -1};
  longint srx_at[2] = '{-1, -1};

  // +SRX_AFTER moves SRX, counted from the first held read
  longint srx_after = AgeWrap + 600;

  function new();
    super.new("test_wb_age_self_refresh");
    void'($value$plusargs("SRX_AFTER=%d", srx_after));
    watchdog = 334000 + srx_after;
  endfunction

  // Two ranks and the largest AGE_CAP, so that an age that wrapped would hold the write-backs for
  // thousands of cycles after SRX
  function void configure();
    env.dcfg.two_ranks = 1;
    env.map.set_layout(env.dcfg.pop(), 0);
    env.fw.age_cap = 4095;
  endfunction

  function int line_group(bit [39:0] line);
    int group;
    void'(line_index(line, group));
    return group;
  endfunction

  // The hosts only read rank 1, so every RD and WR of a region line is a patrol step's own
  local function void watch();
    int        ref_chan;
    phy_row_t  row;
    phy_col_t  col;
    bit [39:0] line;
    ref_chan = reference_channel(-1);
    for (int g = 0; g < 2; g++) begin
      row = env.phy_vif[ref_chan].row[g];
      col = env.phy_vif[ref_chan].col[g];
      if (row.op == ROW_SRE && sre_at[g] < 0) sre_at[g] = env.now();
      if (row.op == ROW_SRX && srx_at[g] < 0) srx_at[g] = env.now();
      if (col.op != COL_RD && col.op != COL_WR) continue;
      line = sf_col_line(env, ref_chan, g, col);
      if (!target.exists(line)) continue;
      if (col.op == COL_RD && !read_at.exists(line)) read_at[line] = env.now();
      if (col.op == COL_WR) begin
        if (!write_at.exists(line)) write_at[line] = env.now();
        if (!write_count.exists(line)) write_count[line] = 0;
        write_count[line]++;
      end
    end
  endfunction

  task body();
    bit [39:0] held[$];
    longint    first_read;
    longint    last_read;
    longint    request;
    int        early;
    int        flushed;
    longint    release_at;
    longint    latest;
    longint    bound;
    longint    start;
    int        twice;
    sf_axi_txn reads[$];

    // Patrol region at the start of rank 0, host lines in rank 1
    boot();
    fill_walk_region(Span);
    for (longint i = 0; i < Span; i++) for (int g = 0; g < 2; g++) target[walk_line(g, i)] = 1;
    pool.delete();
    for (int i = 0; i < 256; i++) pool.push_back(walk_line(i % 2, group_lines() / 2 + longint'($urandom % 4096)));
    prefill();
    settle();
    env.fw.wait_idle();
    write_pct = 0;
    set_backpressure(100, 0);
    depth    = 16;
    id_count = 16;
    traffic_background(100000000);
    env.wait_cycles(500);

    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (watching && env.sys.rst_n) watch();
      end
    join_none
    watching = 1;

    // A few patrol steps per group, fewer than a batch, so their write-backs wait for the age cap
    env.fw.patrol          = 1;
    env.fw.patrol_interval = 8;
    env.fw.write(SF_REG_RAS_PATROL, env.fw.patrol_interval);
    env.fw.set_ras_ctrl();
    start = env.now();
    while (read_at.size() < 12 && env.now() - start < 2000) env.wait_cycles(1);
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    do begin
      last_read = -1;
      foreach (read_at[l]) if (read_at[l] > last_read) last_read = read_at[l];
      env.wait_cycles(8);
    end while (env.now() - last_read < longint'(env.fw.rd_lat_max) + 40);

    // Rank 0 into self-refresh once the read data of every step has returned
    request = env.now();
    env.fw.write(SF_REG_SCHED_SR, 1);
    while ((sre_at[0] < 0 || sre_at[1] < 0) && env.now() - request < 3000) env.wait_cycles(1);
    if (sre_at[0] < 0 || sre_at[1] < 0) sf_tb_report::fail("no SRE in both groups within 3000 cycles of SCHED_SR");
    first_read = -1;
    early      = 0;
    flushed    = 0;
    foreach (read_at[l]) begin
      if (write_at.exists(l) && write_at[l] < request) early++;
      else if (write_at.exists(l) && write_at[l] < sre_at[line_group(l)]) flushed++;
      else begin
        held.push_back(l);
        if (first_read < 0 || read_at[l] < first_read) first_read = read_at[l];
      end
    end
    $display("SRE %0d and %0d cycles after the SCHED_SR write; of %0d patrol write-backs %0d went out before the write, %0d between the write and SRE, and %0d still wait at SRE",
             sre_at[0] - request, sre_at[1] - request, read_at.size(), early, flushed, held.size());
    if (held.size() == 0)
      sf_tb_report::fail("no patrol write-back still waits at SRE, so none can be held across self-refresh");

    // SRX once the oldest held write-back has waited just over 2^16 cycles, so an age that wrapped
    // would look a few hundred cycles old against an AGE_CAP of 4095
    release_at = first_read + srx_after;
    while (env.now() < release_at) env.wait_cycles(256);
    env.fw.write(SF_REG_SCHED_SR, 0);
    start = env.now();
    while ((srx_at[0] < 0 || srx_at[1] < 0) && env.now() - start < 3000) env.wait_cycles(1);
    if (srx_at[0] < 0 || srx_at[1] < 0) sf_tb_report::fail("no SRX in both groups within 3000 cycles");

    // Past the age cap at SRX, so out as soon as tXS has passed
    bound = longint'(env.tm.to_regs().xs) + 4 * longint'(env.fw.alert_window) + 256;
    start = env.now();
    while (env.now() - start < 8192) begin
      bit all;
      all = 1;
      foreach (held[i]) if (!write_at.exists(held[i]) || write_at[held[i]] < srx_at[line_group(held[i])]) all = 0;
      if (all) break;
      env.wait_cycles(16);
    end
    latest = -1;
    foreach (held[i]) begin
      longint after;
      int     group;
      group = line_group(held[i]);
      if (!write_at.exists(held[i]) || write_at[held[i]] < srx_at[group]) begin
        sf_tb_report::error($sformatf("held write-back of line %0h not sent within 8192 cycles of SRX", held[i]));
        continue;
      end
      after = write_at[held[i]] - srx_at[group];
      if (after > latest) latest = after;
      if (after > bound)
        sf_tb_report::error($sformatf("held write-back of line %0h sent %0d cycles after SRX, more than %0d", held[i],
                                      after, bound));
    end
    twice = 0;
    foreach (write_count[l]) if (write_count[l] != 1) twice++;
    $display("write-back age across self-refresh: %0d write-backs held from %0d cycles before SRE, SRX %0d cycles after the first held read, the last held write-back %0d cycles after SRX (bound %0d, AGE_CAP %0d), %0d lines written more than once",
             held.size(), sre_at[0] - first_read, srx_at[0] - first_read, latest, bound, env.fw.age_cap, twice);
    if (twice != 0) sf_tb_report::error($sformatf("%0d patrol lines written back more than once", twice));
    watching = 0;
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;

    // Every line of the region reads back the data the hosts wrote
    env.drain();
    env.fw.wait_idle();
    for (longint i = 0; i < Span; i++)
      for (int g = 0; g < 2; g++) reads.push_back(env.read_line(int'((2 * i + g) % 4), walk_line(g, i), random_id()));
    env.drain();
    foreach (reads[i])
      if (reads[i].resp != 2'b00)
        sf_tb_report::error($sformatf("line %0h returned response %0d after the self-refresh", reads[i].line,
                                      reads[i].resp));
  endtask
endclass

function automatic sf_test_base sf_test_create_maint(string name);
  test_ms2_last_writeback  last_writeback;
  test_ms3_second_kill     second_kill;
  test_ms3_walk_ue_line    walk_ue_line;
  test_wb_age_self_refresh age_self_refresh;
  case (name)
    "test_ms2_last_writeback":  begin last_writeback = new(); return last_writeback; end
    "test_ms3_second_kill":     begin second_kill = new(); return second_kill; end
    "test_ms3_walk_ue_line":    begin walk_ue_line = new(); return walk_ue_line; end
    "test_wb_age_self_refresh": begin age_self_refresh = new(); return age_self_refresh; end
    default: return null;
  endcase
endfunction
