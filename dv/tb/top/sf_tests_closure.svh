// Directed cases for corners of the RAS unit, the init-list player and the maintenance port

// One correctable device in every channel of a stripe
class test_five_channel_ce extends sf_scrub_test_base;
  localparam int PerGroup = 12;

  function new();
    super.new("test_five_channel_ce");
    watchdog = 150000;
  endfunction

  function void configure();
    env.fw.dev_threshold = 0;
  endfunction

  // One CE entry per line naming channel 0 and its device. Lines of one group may be decoded
  // in another order than their R beats, so entries are matched by address.
  task check_entries(int dev0);
    bit        valid;
    bit [31:0] info;
    bit [31:0] addr;
    int        expected[bit [32:0]];
    foreach (pool[i]) begin
      bit         line_group;
      dram_addr_t line_addr;
      env.map.decode(pool[i], line_group, line_addr);
      expected[{line_group, 32'(line_addr)}] = 1;
    end
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.log_pop(valid, info, addr);
      if (!valid) break;
      if (info[10:8] != 3'(ERR_CE) || info[3:1] != 3'd0 || int'(info[7:4]) != dev0 || info[13:12] != 2'(SRC_HOST) ||
          !expected.exists({info[0], addr}) || expected[{info[0], addr}] == 0)
        sf_tb_report::error($sformatf("log entry %s, a CE of channel 0 device %0d on a line read once expected",
                                      entry_text(info[10:8], info[0], info[3:1], info[7:4], info[13:12], addr), dev0));
      else expected[{info[0], addr}] = 0;
    end
    foreach (expected[key])
      if (expected[key] != 0) sf_tb_report::error($sformatf("no log entry for group %0d line %08h", key[32], key[31:0]));
  endtask

  task body();
    int               dev[5];
    int               per_group[2];
    sf_scrub_counts_t counts;
    bit [31:0]        status;

    env.fw.boot();
    make_balanced_pool(PerGroup);
    prefill();
    env.fw.wait_idle();

    for (int c = 0; c < 5; c++) begin
      int kind;
      dev[c] = int'($urandom % 10);
      kind   = fixed_kind();
      env.device_fault(-1, c, dev[c], kind, random_pattern());
      sf_tb_report::info($sformatf("channel %0d device %0d fails (%s)", c, dev[c], kind_names[kind]));
    end

    env.sb.account_host = 1;
    begin_phase();
    read_pool("five failed devices", per_group);
    env.fw.wait_idle();
    check_counts("five channels", 0, 0, 0, 0, counts);
    check_entries(dev[0]);

    // Every line is a correction in every channel, whatever the model says
    for (int c = 0; c < 5; c++)
      expect_count($sformatf("CHAN_CE%0d increase", c), counts.chan_ce[c] - counts_before.chan_ce[c], 2 * PerGroup);
    expect_count("LINE_CE increase", counts.line_ce - counts_before.line_ce, 2 * PerGroup);
    expect_count("LINE_UE increase", counts.line_ue - counts_before.line_ue, 0);
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_CE_LSB] || status[SF_REG_IRQ_STATUS_UE_LSB])
      sf_tb_report::error($sformatf("IRQ_STATUS %03h after corrected lines only, CE alone expected", status));
  endtask
endclass

// Device bucket leaks that meet charges of the same bucket
class test_leak_meets_charge extends sf_scrub_test_base;
  localparam int PerGroup  = 48;
  localparam int Threshold = 40;
  localparam int Dense     = 200;
  localparam int Passes    = 6;
  localparam int Sweep     = 40;

  function new();
    super.new("test_leak_meets_charge");
    watchdog = 250000;
  endfunction

  function void configure();
    env.fw.dev_threshold = Threshold;
    env.fw.dev_leak      = 1;
    env.fw.auto_mark     = 1;
  endfunction

  task read_marks(int chan, output bit [31:0] mark[2]);
    for (int g = 0; g < 2; g++) env.fw.read(SF_REG_MARK_BASE + 4 * (g * 20 + chan), mark[g]);
  endtask

  task body();
    int        chan;
    int        dev;
    int        kind;
    int        lines[2];
    int        start_count[2];
    int        slow_count[2];
    int        fast_count[2];
    int        final_count[2];
    int        per_group[2];
    int        line_ce;
    int        line_ce_after;
    bit [31:0] mark[2];
    bit [31:0] status;
    longint    fast_start;
    longint    span;
    int        leaks;
    sf_axi_txn read;

    env.fw.boot();
    make_balanced_pool(PerGroup);
    prefill();
    env.fw.wait_idle();

    chan = int'($urandom % 5);
    dev  = int'($urandom % 10);
    kind = fixed_kind();
    env.device_fault(-1, chan, dev, kind, random_pattern());
    sf_tb_report::info($sformatf("channel %0d device %0d fails (%s), RAS_DEV.LEAK 1, THRESHOLD %0d", chan, dev,
                                 kind_names[kind], Threshold));
    clear_log_and_irq();
    for (int g = 0; g < 2; g++) read_dev_ce(g, chan, dev, start_count[g]);

    // Slow charges: every bucket leaks once per sweep of 40 cycles, so one line per group
    // every 100 cycles never builds a count
    lines = '{0, 0};
    foreach (pool[i]) begin
      read = env.read_line(i % 4, pool[i], 8'(i));
      env.wait_done(read, 5000);
      if (read.resp != 2'b00) sf_tb_report::error($sformatf("slow phase: read of %0h returned %0d", pool[i], read.resp));
      lines[pool_group(i)]++;
      env.wait_cycles(50);
    end
    env.fw.wait_idle();
    read_marks(chan, mark);
    for (int g = 0; g < 2; g++) begin
      read_dev_ce(g, chan, dev, slow_count[g]);
      expect_count($sformatf("slow phase: DEV_CE of group %0d", g), slow_count[g] - start_count[g], lines[g]);
      if (mark[g][4] || mark[g][12])
        sf_tb_report::error($sformatf("slow phase: group %0d took a mark (MARK %04h) from %0d lines spaced over %0d sweeps",
                                      g, mark[g], lines[g], 2 * Sweep));
    end
    read_counter(SF_REG_LINE_CE, line_ce);

    // Fast charges: passes at full rate outrun the sweep, and leaks land on charging cycles. The
    // higher threshold keeps the device charging for many sweeps.
    env.fw.write(SF_REG_RAS_DEV, sf_firmware::field(Dense, 0) | sf_firmware::field(1, 16));
    fast_start = env.now();
    for (int pass = 0; pass < Passes; pass++) read_pool("fast phase", per_group);
    span = env.now() - fast_start;
    env.fw.wait_idle();
    read_marks(chan, mark);
    leaks = int'(span / Sweep) + 1;
    for (int g = 0; g < 2; g++) begin
      read_dev_ce(g, chan, dev, fast_count[g]);
      $display("group %0d: %0d charges in %0d cycles (at most %0d leaks), MARK %04h", g, fast_count[g] - slow_count[g],
               span, leaks, mark[g]);
      if (fast_count[g] - slow_count[g] - leaks >= Dense && !mark[g][4])
        sf_tb_report::error($sformatf("fast phase: group %0d bucket got %0d charges against at most %0d leaks and took no mark",
                                      g, fast_count[g] - slow_count[g], leaks));
      if (mark[g][4] && (mark[g][3:0] != 4'(dev) || fast_count[g] - slow_count[g] < Dense - 1))
        sf_tb_report::error($sformatf("fast phase: group %0d MARK %04h after %0d charges of device %0d", g, mark[g],
                                      fast_count[g] - start_count[g], dev));
      if (mark[g][4]) env.ras.set_mark(g, 0, chan, dev);
    end
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if ((mark[0][4] || mark[1][4]) && !status[SF_REG_IRQ_STATUS_MARK_LSB])
      sf_tb_report::error($sformatf("IRQ_STATUS %03h with a mark taken, MARK expected", status));

    // A marked device charges nothing and its lines are no longer noteworthy
    read_counter(SF_REG_LINE_CE, line_ce);
    read_pool("marked", per_group);
    env.fw.wait_idle();
    read_counter(SF_REG_LINE_CE, line_ce_after);
    for (int g = 0; g < 2; g++) begin
      if (!mark[g][4]) continue;
      read_dev_ce(g, chan, dev, final_count[g]);
      expect_count($sformatf("marked phase: DEV_CE of group %0d", g), final_count[g], fast_count[g]);
    end
    if (mark[0][4] && mark[1][4]) expect_count("marked phase: LINE_CE increase", line_ce_after - line_ce, 0);
  endtask
endclass

// Two decode events and a mark entry in one cycle: the third is lost to OVERFLOW
class test_log_third_lost extends sf_scrub_test_base;
  localparam int PerGroup = 14;
  localparam int Rounds   = 4;

  function new();
    super.new("test_log_third_lost");
    watchdog = 300000;
  endfunction

  function void configure();
    env.fw.dev_threshold = 3;
    env.fw.auto_mark     = 1;
  endfunction

  task body();
    bit [39:0] lines[2][$];
    bit        reached;
    int        line_ce;
    int        line_ue;
    int        line_ce_after;
    int        line_ue_after;
    int        overflow;
    int        overflow_after;
    int        counts[8];
    int        alerts[5];
    int        kills[5];
    int        held;
    int        marks;
    int        events;
    bit [31:0] status;
    bit [31:0] mark;
    sf_axi_txn reads[$];

    env.fw.boot();
    make_balanced_pool(PerGroup * Rounds);
    prefill();
    env.fw.wait_idle();
    foreach (pool[i]) lines[pool_group(i)].push_back(pool[i]);

    reached = 0;
    for (int round = 0; round < Rounds && !reached; round++) begin
      int chan;
      int dev;
      chan = int'($urandom % 5);
      dev  = int'($urandom % 10);
      env.clear_faults();
      env.device_fault(-1, chan, dev, fixed_kind(), random_pattern());
      clear_log_and_irq();
      read_counter(SF_REG_LINE_CE, line_ce);
      read_counter(SF_REG_LINE_UE, line_ue);
      env.fw.read(SF_REG_LOG_STATUS, status);
      overflow = int'(status[31:16]);

      // Both groups at full rate, so the mark's entry lands beside two decode entries
      reads.delete();
      for (int i = 0; i < PerGroup; i++) begin
        for (int g = 0; g < 2; g++)
          reads.push_back(env.read_line((2 * i + g) % 4, lines[g][round * PerGroup + i], 8'(i)));
      end
      env.drain();
      env.fw.wait_idle();
      foreach (reads[i])
        if (reads[i].resp != 2'b00) sf_tb_report::error($sformatf("read of %0h returned %0d", reads[i].line, reads[i].resp));

      read_counter(SF_REG_LINE_CE, line_ce_after);
      read_counter(SF_REG_LINE_UE, line_ue_after);
      marks = 0;
      for (int g = 0; g < 2; g++) begin
        env.fw.read(SF_REG_MARK_BASE + 4 * (g * 20 + chan), mark);
        if (mark[4] && mark[3:0] == 4'(dev)) marks++;
        else sf_tb_report::error($sformatf("round %0d: group %0d MARK %04h, device %0d of channel %0d expected", round,
                                           g, mark, dev, chan));
      end
      env.fw.read(SF_REG_IRQ_STATUS, status);
      read_log(counts, alerts, kills, overflow_after);
      held   = 0;
      foreach (counts[i]) held += counts[i];
      events = (line_ce_after - line_ce) + (line_ue_after - line_ue) + marks;
      $display("round %0d: channel %0d device %0d, %0d events (%0d lines, %0d marks), %0d held (%0d ERR_CE, %0d ERR_MARK), OVERFLOW +%0d",
               round, chan, dev, events, events - marks, marks, held, counts[ERR_CE], counts[ERR_MARK],
               overflow_after - overflow);

      if (held + overflow_after - overflow != events)
        sf_tb_report::error($sformatf("round %0d: %0d entries held plus %0d lost, %0d events", round, held,
                                      overflow_after - overflow, events));
      if (held >= ErrorLogDepth)
        sf_tb_report::error($sformatf("round %0d: the log filled up (%0d entries)", round, held));
      if (overflow_after != overflow && !status[SF_REG_IRQ_STATUS_LOG_OVERFLOW_LSB])
        sf_tb_report::error($sformatf("round %0d: entries lost but IRQ_STATUS %03h has no LOG_OVERFLOW", round, status));
      if (overflow_after == overflow && status[SF_REG_IRQ_STATUS_LOG_OVERFLOW_LSB])
        sf_tb_report::error($sformatf("round %0d: LOG_OVERFLOW set with nothing lost", round));
      if (!status[SF_REG_IRQ_STATUS_MARK_LSB])
        sf_tb_report::error($sformatf("round %0d: IRQ_STATUS %03h without MARK", round, status));
      reached = (overflow_after != overflow) && held < ErrorLogDepth;

      // Marks off again for the next round
      for (int g = 0; g < 2; g++) env.set_marks(g, 0, chan, 0, 0, 0);
    end
    env.clear_faults();
    if (!reached)
      sf_tb_report::error($sformatf("no entry lost to a third event in one cycle in %0d rounds", Rounds));
  endtask
endclass

// Patrol over a written region with its step offered every cycle, against a disturbance
virtual class sf_closure_patrol_base extends sf_scrub_test_base;
  localparam int Region = 384;

  function new(string name);
    super.new(name);
  endfunction

  function void configure();
    env.fw.patrol_interval = 1;
    env.fw.dev_threshold   = 1000;
  endfunction

  task patrol(bit on);
    env.fw.patrol = on;
    env.fw.set_ras_ctrl();
  endtask

  // After n patrol steps of a group its first n lines in patrol order have been read, each
  // once. The scheduler may send the reads of different lines in any order.
  function int check_patrol_order(string phase);
    int errors;
    int index[bit [31:0]];
    errors = 0;
    for (int g = 0; g < 2; g++) begin
      index.delete();
      foreach (region_addr[g][i]) index[32'(region_addr[g][i])] = i;
      if (visits[g].size() > region[g].size()) begin
        sf_tb_report::error($sformatf("%s: patrol of group %0d ran past the written region (%0d lines)", phase, g,
                                      visits[g].size()));
        errors++;
        continue;
      end
      foreach (visits[g][i]) begin
        if (!index.exists(visits[g][i]) || index[visits[g][i]] >= visits[g].size()) begin
          sf_tb_report::error($sformatf("%s: patrol of group %0d read %08h, not among its first %0d lines", phase, g,
                                        visits[g][i], visits[g].size()));
          errors++;
        end
      end
      for (int i = 0; i < visits[g].size(); i++) begin
        if (reads_of(g, region_addr[g][i]) != 1) begin
          sf_tb_report::error($sformatf("%s: line %0d of group %0d read %0d times by patrol", phase, i, g,
                                        reads_of(g, region_addr[g][i])));
          errors++;
        end
      end
    end
    return errors;
  endfunction

  // Reads of lines outside the region are host or demand reads, not patrol visits
  task patrol_outcome(string phase, int demand_queued, int demand_writes);
    sf_scrub_counts_t counts;
    int               written;
    int               ue_lines;
    collect_visits();
    for (int g = 0; g < 2; g++) begin
      bit [31:0] kept[$];
      foreach (visits[g][i])
        if (walk_pos(dram_addr_t'(visits[g][i])) < 32'(4 * region[g].size())) kept.push_back(visits[g][i]);
      visits[g] = kept;
    end
    void'(check_patrol_order(phase));
    written = account_visits(int'(SRC_PATROL), ue_lines);
    if (ue_lines != 0) sf_tb_report::error($sformatf("%s: patrol found %0d UE lines in the written region", phase, ue_lines));
    check_counts(phase, written + demand_writes, visits[0].size() + visits[1].size(), demand_queued, 0, counts);
    void'(check_write_backs(phase));
    $display("%s: patrol visited %0d and %0d lines", phase, visits[0].size(), visits[1].size());
  endtask
endclass

// A demand scrub and a patrol step due in the same cycle
class test_demand_before_patrol extends sf_closure_patrol_base;
  localparam int HostLines  = 4;
  localparam int BoundSlack = 512;

  // Column commands to the host lines on the reference channel, for the account
  bit         watching;
  dram_addr_t watched_addr[$];
  int         watched_group[$];
  longint     host_read_at[$];
  longint     scrub_read_at[$];
  longint     write_at[$];

  function new();
    super.new("test_demand_before_patrol");
    watchdog = 250000;
  endfunction

  function void configure();
    super.configure();
    env.fw.demand     = 1;
    env.fw.demand_cap = 16;
  endfunction

  // The first RD of a host line is the host read, the second its demand scrub
  local function void watch();
    int         chan;
    phy_col_t   col;
    dram_addr_t addr;
    chan = reference_channel(-1);
    for (int g = 0; g < 2; g++) begin
      col = env.phy_vif[chan].col[g];
      if (col.op != COL_RD && col.op != COL_WR) continue;
      addr      = '0;
      addr.rank = col.rank;
      addr.bg   = col.bg;
      addr.bank = col.bank;
      addr.col  = col.col;
      addr.row  = RowWidth'(env.phy[chan].dimm[g].bank_row[col.rank][col.bg][col.bank]);
      foreach (watched_addr[i]) begin
        if (watched_group[i] != g || watched_addr[i] != addr) continue;
        if (col.op == COL_WR && write_at[i] < 0) write_at[i] = env.now();
        else if (col.op == COL_RD && host_read_at[i] < 0) host_read_at[i] = env.now();
        else if (col.op == COL_RD && scrub_read_at[i] < 0) scrub_read_at[i] = env.now();
      end
    end
  endfunction

  // Cycles from an earlier event to a later one, or -1 if either is missing
  local function longint delay(longint from, longint to);
    return (from < 0 || to < 0) ? -1 : to - from;
  endfunction

  // Both bounds are AGE_CAP + 512. A host RD is measured from its AR handshake. A demand
  // scrub request is queued inside the block once the host read's data has returned, which the
  // ports don't show, so we measure its WR from the host RD. That is earlier than the request,
  // so the check is stricter than the bound and can't pass a late scrub.
  local function void check_bounds(bit [39:0] host[$], sf_axi_txn reads[$], longint start);
    longint bound;
    longint read_delay;
    longint write_delay;
    longint read_max;
    longint write_max;
    bound     = longint'(env.fw.age_cap) + BoundSlack;
    read_max  = -1;
    write_max = -1;
    $display("demand scrub account, AGE_CAP %0d, bound %0d cycles from the AR handshake to the host RD and from the host RD to the scrub WR",
             env.fw.age_cap, bound);
    foreach (host[i]) begin
      read_delay  = delay(reads[i].accept_time, host_read_at[i]);
      write_delay = delay(host_read_at[i], write_at[i]);
      $display("line %0h (group %0d): AR %0d, host RD %0d, first R %0d, scrub RD %0d, WR %0d cycles after the host reads were sent; host RD %0d cycles after its AR, WR %0d cycles after the host RD",
               host[i], watched_group[i], delay(start, reads[i].accept_time), delay(start, host_read_at[i]),
               delay(start, reads[i].first_r_time), delay(start, scrub_read_at[i]), delay(start, write_at[i]),
               read_delay, write_delay);
      if (read_delay > read_max) read_max = read_delay;
      if (write_delay > write_max) write_max = write_delay;

      if (read_delay < 0)
        sf_tb_report::error($sformatf("host read of line %0h: no AR handshake or no RD seen", host[i]));
      else if (read_delay > bound)
        sf_tb_report::error($sformatf("host read of line %0h: RD %0d cycles after its AR handshake, %0d past the bound of AGE_CAP + 512 = %0d",
                                      host[i], read_delay, read_delay - bound, bound));
      if (write_at[i] < 0)
        sf_tb_report::error($sformatf("demand scrub of line %0h: never written back", host[i]));
      else if (write_delay > bound)
        sf_tb_report::error($sformatf("demand scrub of line %0h: WR %0d cycles after the host RD, %0d past the bound of AGE_CAP + 512 = %0d",
                                      host[i], write_delay, write_delay - bound, bound));
    end
    $display("longest host RD delay %0d and longest demand scrub WR delay %0d cycles, bound %0d", read_max, write_max,
             bound);
  endfunction

  task body();
    bit [39:0]     host[$];
    dram_addr_t    host_addr[$];
    int            host_group[$];
    bit [639:0]    flipped[$];
    bit [639:0]    bursts[5];
    bit [639:0]    expected[5];
    sf_axi_txn     reads[$];
    sf_axi_txn     values[$];
    sf_ref_event_t ev;
    int            chan;
    int            dev;
    bit [7:0]      pattern;
    int            queued;
    int            source_count[4];
    int            entries;
    longint        start;
    longint        limit;
    bit            done;
    bit            valid;
    bit [31:0]     info;
    bit [31:0]     addr;

    // Patrol takes at most one step per cycle and group, from 64 cycles before the host reads
    // until the loop ends, so the written region covers that many lines and patrol never reads
    // an unwritten one. The loop limit is twice both bounds together, only so that a lost
    // scrub cannot hang the test.
    limit = 4 * (longint'(env.fw.age_cap) + BoundSlack);
    env.fw.boot();
    make_region(int'(limit) + 256);
    prefill();

    // Host lines outside the region, one device flipped in their stored cells
    for (int g = 0; g < 2; g++) begin
      while (host.size() < HostLines * (g + 1)) begin
        bit         line_group;
        dram_addr_t line_addr;
        bit [39:0]  line;
        line = env.map.random_line();
        env.map.decode(line, line_group, line_addr);
        if (int'(line_group) != g || walk_pos(line_addr) < 32'(4 * region[g].size())) continue;
        host.push_back(line);
        host_addr.push_back(line_addr);
        host_group.push_back(g);
      end
    end
    foreach (host[i]) void'(env.write_line(i % 4, host[i], random_id(), env.random_line_data()));
    env.drain();
    env.fw.wait_idle();
    chan    = int'($urandom % 5);
    dev     = int'($urandom % 10);
    pattern = random_pattern();
    foreach (host[i]) begin
      corrupt(host_group[i], host_addr[i], chan, dev, pattern);
      stored(host_group[i], host_addr[i], bursts);
      flipped.push_back(bursts[chan]);
    end
    sf_tb_report::info($sformatf("channel %0d device %0d flipped (%02h) in %0d host lines", chan, dev, pattern,
                                 host.size()));
    snapshot();
    begin_phase();
    track(1);
    foreach (host[i]) begin
      watched_addr.push_back(host_addr[i]);
      watched_group.push_back(host_group[i]);
      host_read_at.push_back(-1);
      scrub_read_at.push_back(-1);
      write_at.push_back(-1);
    end
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (watching && env.sys.rst_n) watch();
      end
    join_none
    watching = 1;

    // Patrol offers a step every cycle from here on, so every demand scrub meets one
    patrol(1);
    env.wait_cycles(64);
    foreach (host[i]) reads.push_back(env.read_line(i % 4, host[i], 8'(i)));
    start = env.now();
    done  = 0;
    while (!done && env.now() - start < limit) begin
      env.wait_cycles(8);
      done = 1;
      foreach (host[i]) if (env.phy[reference_channel(-1)].dimm[host_group[i]].writes_at(host_addr[i]) == 0) done = 0;
    end
    patrol(0);
    env.drain();
    env.fw.wait_idle();
    env.wait_cycles(200);
    env.fw.wait_idle();
    watching = 0;
    check_bounds(host, reads, start);
    if (!done)
      sf_tb_report::error($sformatf("demand scrubs not all written back within %0d cycles of patrol at INTERVAL 1",
                                    limit));

    // Host read, then its demand scrub, both from the corrupted stripe. The scoreboard takes
    // the host read as clean, because the model knows nothing of flipped cells.
    foreach (host[i]) begin
      bit uneven;
      if (reads[i].resp != 2'b00) sf_tb_report::error($sformatf("host read of %0h returned %0d", host[i], reads[i].resp));
      for (int c = 0; c < 5; c++) bursts[c] = env.phy[c].dimm[host_group[i]].peek(host_addr[i]);
      env.sb.final_values(host[i], values);
      env.code.stripe_bursts(values[0].data, 1'(host_group[i]), host_addr[i], expected);
      bursts[chan] = flipped[i];
      ev = env.ras.decode_event(bursts, 1'(host_group[i]), host_addr[i]);
      env.ras.account(ev, 1'(host_group[i]), host_addr[i], int'(SRC_HOST));
      env.ras.account(ev, 1'(host_group[i]), host_addr[i], int'(SRC_DEMAND));
      if (env.phy[chan].dimm[host_group[i]].peek(host_addr[i]) != expected[chan])
        sf_tb_report::error($sformatf("host line %0h not repaired on channel %0d", host[i], chan));
      if (writes_of(host_group[i], host_addr[i], uneven) != 1 || uneven)
        sf_tb_report::error($sformatf("host line %0h written %0d times by its demand scrub", host[i],
                                      writes_of(host_group[i], host_addr[i], uneven)));
    end
    patrol_outcome("demand and patrol", host.size(), host.size());

    // One CE entry per host read and per demand scrub, none from patrol
    source_count = '{0, 0, 0, 0};
    entries      = 0;
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.log_pop(valid, info, addr);
      if (!valid) break;
      entries++;
      source_count[info[13:12]]++;
      if (info[10:8] != 3'(ERR_CE) || int'(info[3:1]) != chan || int'(info[7:4]) != dev)
        sf_tb_report::error($sformatf("log entry type %0d channel %0d device %0d source %0d, CE of channel %0d device %0d expected",
                                      info[10:8], info[3:1], info[7:4], info[13:12], chan, dev));
    end
    expect_count("host CE entries", source_count[SRC_HOST], host.size());
    expect_count("demand CE entries", source_count[SRC_DEMAND], host.size());
    expect_count("patrol entries", source_count[SRC_PATROL], 0);
    read_counter(SF_REG_DEMAND_QUEUED, queued);
    $display("DEMAND_QUEUED %0d, log entries %0d (host %0d, demand %0d)", queued - counts_before.demand_queued, entries,
             source_count[SRC_HOST], source_count[SRC_DEMAND]);
    track(0);
  endtask
endclass

// Patrol steps waiting while a timing commit quiesces both groups
class test_scrub_quiesce extends sf_closure_patrol_base;
  function new();
    super.new("test_scrub_quiesce");
    watchdog = 250000;
  endfunction

  task body();
    timing_cfg_t fast;
    timing_cfg_t slow;

    env.fw.boot();
    make_region(Region);
    prefill();
    env.fw.wait_idle();
    snapshot();
    begin_phase();
    track(1);

    // A slower set committed with patrol offering a step every cycle, then the fast set back
    fast     = env.tm.to_regs();
    slow     = fast;
    slow.rcd = fast.rcd + 2;
    slow.rp  = fast.rp + 1;
    slow.rc  = fast.rc + 1;
    patrol(1);
    env.wait_cycles(40);
    env.fw.set_timing(slow);
    env.wait_cycles(40);
    patrol(0);
    env.fw.wait_idle();
    env.wait_cycles(200);
    env.fw.wait_idle();
    patrol_outcome("patrol across a commit", 0, 0);
    env.fw.set_timing(fast);
    track(0);
  endtask
endclass

// CTRL.INIT_START written while the player sends the rebuild list
class test_init_start_rebuild extends sf_rebuild_test_base;
  function new();
    super.new("test_init_start_rebuild");
    watchdog = 200000;
  endfunction

  function int mr_total(int chan, int group);
    int total;
    total = 0;
    foreach (env.phy[chan].dimm[group].mr_received[key]) total += env.phy[chan].dimm[group].mr_received[key];
    return total;
  endfunction

  task body();
    int        victim;
    int        mr_before[5][2];
    bit [63:0] entries[$];
    bit [31:0] status;
    bit [31:0] status_after;
    bit [18:0] key;
    int        count;

    boot();
    make_pool(32);
    prefill();
    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    for (int c = 0; c < 5; c++) for (int g = 0; g < 2; g++) mr_before[c][g] = mr_total(c, g);

    begin_rebuild(victim, 0);
    env.fw.read(SF_REG_STATUS, status);
    env.fw.write(SF_REG_CTRL, env.fw.ctrl | sf_firmware::field(1, SF_REG_CTRL_INIT_START_LSB));
    env.fw.read(SF_REG_STATUS, status_after);
    sf_tb_report::info($sformatf("INIT_START written with STATUS %02h, then %02h", status, status_after));
    if (!status[SF_REG_STATUS_INIT_BUSY_LSB] || !status_after[SF_REG_STATUS_INIT_BUSY_LSB])
      sf_tb_report::error("the rebuild list was not playing around the INIT_START write");

    traffic_background(40);
    wait_join();
    wait_traffic();
    env.drain();
    env.wait_cycles(1000);
    env.fw.read(SF_REG_STATUS, status);
    if (!status[SF_REG_STATUS_INIT_DONE_LSB] || status[SF_REG_STATUS_INIT_BUSY_LSB])
      sf_tb_report::error($sformatf("STATUS %02h after the join, INIT_DONE without INIT_BUSY expected", status));

    // The rebuild list reached the new DIMM once, and no list reached the others
    env.fw.init_list(entries);
    for (int g = 0; g < 2; g++) begin
      foreach (entries[i]) begin
        if (entries[i][4:0] != 5'(16 + 4) && entries[i][4:0] != 5'(16 + 3)) continue;
        key = (entries[i][4:0] == 5'(16 + 3)) ? {1'b1, 2'($clog2(entries[i][15:12])), entries[i][28:21], 8'h00} :
                                                {1'b0, 2'($clog2(entries[i][15:12])), entries[i][28:21], entries[i][36:29]};
        count = env.phy[victim].dimm[g].mr_received.exists(key) ? env.phy[victim].dimm[g].mr_received[key] : 0;
        if (count != 1)
          sf_tb_report::error($sformatf("channel %0d%s got entry %0d of the rebuild list %0d times", victim,
                                        g ? "B" : "A", i, count));
      end
      for (int c = 0; c < 5; c++) begin
        if (c == victim) continue;
        if (mr_total(c, g) != mr_before[c][g])
          sf_tb_report::error($sformatf("channel %0d%s got %0d mode register commands during the rebuild", c,
                                        g ? "B" : "A", mr_total(c, g) - mr_before[c][g]));
      end
    end

    // A firmware kill stops the rebuild, which has no walk steps at SHARE 0
    running      = 0;
    stop_polling = 1;
    env.kill_channel(victim);
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_REBUILD_BUSY_LSB), 0, 200, "rebuild stop");
    env.fw.read(SF_REG_STATUS, status);
    if (status[SF_REG_STATUS_REBUILD_DONE_LSB] || status[SF_REG_STATUS_INIT_BUSY_LSB])
      sf_tb_report::error($sformatf("STATUS %02h after the stop, REBUILD_DONE and INIT_BUSY clear expected", status));
    for (int c = 0; c < 5; c++)
      for (int g = 0; g < 2; g++)
        if (c != victim && mr_total(c, g) != mr_before[c][g])
          sf_tb_report::error($sformatf("channel %0d%s got a list after the rebuild stopped", c, g ? "B" : "A"));

    // A rebuild stopped in its list ends the list too. Nothing more reaches any channel,
    // INIT_BUSY clears with INIT_DONE clear, and an INIT_START then plays the list in the RAM
    // as a boot list on every channel in service.
    replace_dimms(victim, 0);
    begin_rebuild(victim, 0);
    env.fw.init_list(entries);
    running = 0;
    env.fw.read(SF_REG_STATUS, status);
    if (!status[SF_REG_STATUS_INIT_BUSY_LSB])
      sf_tb_report::error("the rebuild list had ended before the kill");
    env.kill_channel(victim);
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_REBUILD_BUSY_LSB), 0, 50, "rebuild stop in its list");
    for (int c = 0; c < 5; c++) for (int g = 0; g < 2; g++) mr_before[c][g] = mr_total(c, g);
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_INIT_BUSY_LSB), 0, 4 * env.fw.alert_window,
                "list stop");
    env.fw.read(SF_REG_STATUS, status);
    if (status[SF_REG_STATUS_INIT_DONE_LSB] || status[SF_REG_STATUS_REBUILD_DONE_LSB])
      sf_tb_report::error($sformatf("STATUS %02h after a stop in the list, INIT_DONE and REBUILD_DONE clear expected",
                                    status));
    env.wait_cycles(2000);
    for (int c = 0; c < 5; c++)
      for (int g = 0; g < 2; g++)
        if (mr_total(c, g) != mr_before[c][g])
          sf_tb_report::error($sformatf("channel %0d%s got %0d mode register commands after the stop in the list", c,
                                        g ? "B" : "A", mr_total(c, g) - mr_before[c][g]));
    env.fw.ctrl = 0;
    env.fw.write(SF_REG_CTRL, sf_firmware::field(1, SF_REG_CTRL_INIT_START_LSB));
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_INIT_DONE_LSB) |
                sf_firmware::field(1, SF_REG_STATUS_INIT_BUSY_LSB),
                sf_firmware::field(1, SF_REG_STATUS_INIT_DONE_LSB), 5000, "boot list after the stop");
    for (int g = 0; g < 2; g++) begin
      for (int c = 0; c < 5; c++) begin
        bit [31:0] value;
        if (c == victim) begin
          if (mr_total(c, g) != mr_before[c][g])
            sf_tb_report::error($sformatf("killed channel %0d%s got %0d mode register commands", c, g ? "B" : "A",
                                          mr_total(c, g) - mr_before[c][g]));
          continue;
        end
        foreach (entries[i]) begin
          int seen;
          if (entries[i][4:0] != 5'(16 + 4) && entries[i][4:0] != 5'(16 + 3)) continue;
          key = (entries[i][4:0] == 5'(16 + 3)) ? {1'b1, 2'($clog2(entries[i][15:12])), entries[i][28:21], 8'h00} :
                                                  {1'b0, 2'($clog2(entries[i][15:12])), entries[i][28:21], entries[i][36:29]};
          seen = env.phy[c].dimm[g].mr_received.exists(key) ? env.phy[c].dimm[g].mr_received[key] : 0;
          if (seen < 1)
            sf_tb_report::error($sformatf("channel %0d%s never got entry %0d of the list", c, g ? "B" : "A", i));
        end
        if (mr_total(c, g) - mr_before[c][g] != 4 * env.map.ranks())
          sf_tb_report::error($sformatf("channel %0d%s got %0d mode register commands from the list, %0d expected", c,
                                        g ? "B" : "A", mr_total(c, g) - mr_before[c][g], 4 * env.map.ranks()));
        env.fw.read(c == 4 ? (g ? SF_REG_MRR_G1_HI : SF_REG_MRR_G0_HI) : (g ? SF_REG_MRR_G1_LO : SF_REG_MRR_G0_LO), value);
        if (value[8 * (c % 4) +: 8] != env.fw.mr_data[env.fw.mrr_index])
          sf_tb_report::error($sformatf("MRR result of group %0d channel %0d is %02h after the list, %02h expected", g, c,
                                        value[8 * (c % 4) +: 8], env.fw.mr_data[env.fw.mrr_index]));
      end
    end
    foreach (mrr_expected[c]) if (c != victim) mrr_expected[c] = env.fw.mr_data[env.fw.mrr_index];
    env.fw.enable();
    traffic(20);
    env.drain();

    // The player takes the next rebuild as usual
    replace_dimms(victim, 0);
    begin_rebuild(victim, 0);
    wait_join();
    running = 0;
    env.kill_channel(victim);
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_REBUILD_BUSY_LSB), 0, 200, "last rebuild stop");
  endtask
endclass

// A rebuild-list MRW that retired while an older MRR of the list waited behind held reads,
// then a CA-parity alert: the retry must not send that MRW again
class test_rewind_retired_mrw extends sf_retire_test_base;
  localparam int Triples  = 32;
  localparam int MaxCases = 3;
  localparam int Margin   = 10;

  int       victim;
  int       ref_chan;
  bit [7:0] mr13_value;
  bit [7:0] data_a[Triples];
  bit [7:0] data_b[Triples];

  // Read retirement per group, from the reference channel's stream and the list's MRRs
  longint   last_read_retire[2];
  longint   write_retire[bit [14:0]][$];
  bit       watching_reads;
  bit       armed;

  // Cases armed: group, triple and the cycle of the MRR
  int       case_group[$];
  int       case_triple[$];
  longint   case_cycle[$];
  sf_retire_aim case_aim[$];

  function new();
    super.new("test_rewind_retired_mrw");
    watchdog = 300000;
  endfunction

  function void configure();
    env.fw.alert_window     = 32;
    env.fw.ca_window        = 2;
    env.dcfg.ca_alert_delay = 2;
    env.dcfg.ca_alert_pulse = 2 + int'($urandom % 11);
    foreach (data_a[k]) begin
      data_a[k] = 8'($urandom);
      data_b[k] = 8'($urandom);
    end
  endfunction

  static function bit [7:0] addr_a(int k);
    return 8'(32 + k);
  endfunction

  static function bit [7:0] addr_b(int k);
    return 8'(64 + k);
  endfunction

  static function bit [7:0] addr_mrr(int k);
    return 8'(128 + k);
  endfunction

  // The boot list for the new DIMM, then triples of MRR, MRW a and MRW b two cycles apart
  function void rebuild_list(ref bit [63:0] entries[$]);
    timing_cfg_t t;
    t = env.tm.to_regs();
    env.fw.init_list(entries);
    for (int k = 0; k < Triples; k++) begin
      entries.push_back(sf_firmware::init_entry(16 + 3, 0, addr_mrr(k), 0, 2));
      entries.push_back(sf_firmware::init_entry(16 + 4, 0, addr_a(k), data_a[k], 2));
      entries.push_back(sf_firmware::init_entry(16 + 4, 0, addr_b(k), data_b[k], 3 + int'($urandom % 10)));
    end
    entries.push_back(sf_firmware::init_entry(16 + 3, 0, env.fw.mr_addr[env.fw.mrr_index], 0,
                                              int'(t.mrd) + int'(t.mrr) + env.fw.rd_lat_max + 4));
  endfunction

  // Retirement of the group's reads as the specification's table gives it, without alerts
  local function void follow_reads();
    phy_col_t col;
    longint   now;
    longint   retire;
    bit [14:0] key;
    dram_addr_t addr;
    now = env.now();
    for (int g = 0; g < 2; g++) begin
      col  = env.phy_vif[ref_chan].col[g];
      addr = '0;
      addr.rank = col.rank;
      addr.bg   = col.bg;
      addr.bank = col.bank;
      addr.col  = col.col;
      key = slot_key(g[0], addr);
      if (col.op == COL_WR) write_retire[key].push_back(now + env.fw.alert_window);
      if (col.op == COL_RD) begin
        retire = now + env.fw.ca_window;
        if (write_retire.exists(key)) begin
          longint pending[$];
          pending = write_retire[key];
          foreach (pending[i]) if (pending[i] > retire) retire = pending[i];
          while (write_retire[key].size() != 0 && write_retire[key][0] <= now) void'(write_retire[key].pop_front());
        end
        if (retire <= last_read_retire[g]) retire = last_read_retire[g] + 1;
        last_read_retire[g] = retire;
      end
      col = env.phy_vif[victim].col[g];
      if (col.op == COL_MRR) begin
        retire = now + env.fw.ca_window;
        if (retire <= last_read_retire[g]) retire = last_read_retire[g] + 1;
        if (armed && case_group.size() < MaxCases && col.mr_addr >= 8'd128 && retire >= now + Margin &&
            aims[victim][g] == null) begin
          int k;
          k = int'(col.mr_addr) - 128;
          case_group.push_back(g);
          case_triple.push_back(k);
          case_cycle.push_back(now);
          case_aim.push_back(sf_retire_aim::mode_register(sf_retire_aim::CaParity, COL_MRW, addr_b(k)));
          aims[victim][g] = case_aim[$];
        end
        last_read_retire[g] = retire;
      end
    end
  endfunction

  task start_read_follower();
    if (watching_reads) return;
    watching_reads = 1;
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n && ref_chan >= 0) follow_reads();
      end
    join_none
  endtask

  function int sends(int group, col_op_e op, bit [7:0] mr_addr);
    int count;
    count = 0;
    foreach (replay.log[victim][group][i]) begin
      sf_replay_cmd entry;
      entry = replay.log[victim][group][i];
      if (!entry.is_row && entry.col.op == op && entry.col.mr_addr == mr_addr) count++;
    end
    return count;
  endfunction

  task body();
    bit [63:0] entries[$];
    bit [31:0] status;
    bit [31:0] value;
    int        reached;
    int        errors;
    int        low;
    int        high;

    env.fw.boot();
    start_observer();
    make_pool(24);
    prefill();

    // The channel is killed and its DIMMs replaced by new ones
    victim   = int'($urandom % 5);
    ref_chan = -1;
    env.kill_channel(victim);
    env.wait_cycles(4 * env.fw.alert_window);
    for (int g = 0; g < 2; g++) env.phy[victim].dimm[g].replace(0);
    for (int c = 0; c < 5; c++) if (ref_chan < 0 && c != victim) ref_chan = c;

    // Replay check on every stream from here on
    replay = new(env.code);
    replay.alert_window         = env.fw.alert_window;
    replay.ca_window            = env.fw.ca_window;
    replay.wrdata_lat           = env.dcfg.wrdata_lat;
    replay.banks                = env.dcfg.banks();
    replay.check_refresh_sets   = env.dcfg.same_bank;
    replay.allow_unknown_writes = 1;
    replay.enabled              = 1;
    for (int c = 0; c < 5; c++) env.phy[c].observer = replay;
    env.sb.replay = replay;
    start_read_follower();

    // Same-line writes and reads keep reads held while the list plays
    write_pct = 50;
    id_count  = 4;
    depth     = 16;
    traffic_background(100000);
    env.wait_cycles(200);

    do mr13_value = 8'($urandom); while (mr13_value == env.fw.mr_data[env.fw.mrr_index]);
    env.fw.mr_data[env.fw.mrr_index] = mr13_value;
    rebuild_list(entries);
    foreach (entries[i]) begin
      env.fw.write(SF_REG_INIT_BASE + 8 * i, entries[i][31:0]);
      env.fw.write(SF_REG_INIT_BASE + 8 * i + 4, entries[i][63:32]);
    end
    env.fw.write(SF_REG_INIT_LEN, entries.size());
    env.fw.write(SF_REG_REBUILD_CTRL, sf_firmware::field(victim, SF_REG_REBUILD_CTRL_CHAN_LSB) |
                                      sf_firmware::field(0, SF_REG_REBUILD_CTRL_SHARE_LSB));
    env.phy[victim].set_checking(1);
    armed = 1;
    env.fw.write(SF_REG_CTRL, env.fw.ctrl | sf_firmware::field(1, SF_REG_CTRL_REBUILD_START_LSB));
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_INIT_BUSY_LSB),
                sf_firmware::field(1, SF_REG_STATUS_INIT_BUSY_LSB), 100, "rebuild list start");
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_INIT_DONE_LSB) |
                sf_firmware::field(1, SF_REG_STATUS_INIT_BUSY_LSB),
                sf_firmware::field(1, SF_REG_STATUS_INIT_DONE_LSB), 20000, "rebuild list");
    armed = 0;
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain();
    env.fw.wait_idle();
    env.wait_cycles(env.fw.alert_window + env.fw.rd_lat_max + 64);

    // Each armed case: the MRR was sent again after the retry, so it was still unretired at
    // the alert, while MRW a had retired and must not appear a second time
    reached = 0;
    foreach (case_group[i]) begin
      int g;
      int k;
      g = case_group[i];
      k = case_triple[i];
      if (!case_aim[i].hit) continue;
      sf_tb_report::info($sformatf("case %0d: MRR of triple %0d in group %0d in cycle %0d, CA-parity error on MRW b in cycle %0d; sends on channel %0d: MRR %0d, MRW a %0d/%0d, MRW b %0d/%0d",
                                   i, k, g, case_cycle[i], case_aim[i].hit_cycle, victim,
                                   sends(g, COL_MRR, addr_mrr(k)), sends(0, COL_MRW, addr_a(k)),
                                   sends(1, COL_MRW, addr_a(k)), sends(0, COL_MRW, addr_b(k)), sends(1, COL_MRW, addr_b(k))));
      if (sends(g, COL_MRR, addr_mrr(k)) < 2) continue;
      reached++;
      for (int s = 0; s < 2; s++) begin
        if (sends(s, COL_MRW, addr_a(k)) != 1)
          sf_tb_report::error($sformatf("MRW to MR%0d retired %0d cycles after its MRR in channel %0d%s and was sent %0d times",
                                        addr_a(k), 3 + env.fw.ca_window, victim, s ? "B" : "A",
                                        sends(s, COL_MRW, addr_a(k))));
        if (sends(s, COL_MRW, addr_b(k)) < 2)
          sf_tb_report::error($sformatf("MRW to MR%0d was dropped in channel %0d%s and sent %0d times", addr_b(k), victim,
                                        s ? "B" : "A", sends(s, COL_MRW, addr_b(k))));
      end
    end
    $display("rewind: %0d cases armed, %0d with the MRR held behind reads at the alert", case_group.size(), reached);
    if (reached == 0) sf_tb_report::error("no alert came while a list MRR was held and the MRW after it had retired");

    // Replay check: host traffic on the channels in service, then the new DIMM alone. Its host
    // reads and writes are left out there, because it saw none of the writes before its join.
    // Every MRW of the list must reach it finally exactly once.
    errors = replay.analyze(5'(1 << victim));
    replay.writes.delete();
    replay.reads_per_line.delete();
    for (int g = 0; g < 2; g++) begin
      sf_replay_cmd kept[$];
      foreach (replay.log[victim][g][i])
        if (replay.log[victim][g][i].is_row || !(replay.log[victim][g][i].col.op inside {COL_RD, COL_WR}))
          kept.push_back(replay.log[victim][g][i]);
      replay.log[victim][g] = kept;
    end
    errors += replay.analyze(~5'(1 << victim));
    if (errors != 0) sf_tb_report::error($sformatf("replay check found %0d errors", errors));
    for (int g = 0; g < 2; g++) begin
      for (int k = 0; k < Triples; k++) begin
        replay.mr_count(victim, g, 0, 0, addr_a(k), data_a[k], low, high);
        if (low > 1 || high < 1)
          sf_tb_report::error($sformatf("replay: MRW to MR%0d reached channel %0d%s finally %0d to %0d times", addr_a(k),
                                        victim, g ? "B" : "A", low, high));
        replay.mr_count(victim, g, 0, 0, addr_b(k), data_b[k], low, high);
        if (low > 1 || high < 1)
          sf_tb_report::error($sformatf("replay: MRW to MR%0d reached channel %0d%s finally %0d to %0d times", addr_b(k),
                                        victim, g ? "B" : "A", low, high));
      end
      env.fw.read(victim == 4 ? (g ? SF_REG_MRR_G1_HI : SF_REG_MRR_G0_HI) : (g ? SF_REG_MRR_G1_LO : SF_REG_MRR_G0_LO),
                  value);
      if (value[8 * (victim % 4) +: 8] != mr13_value)
        sf_tb_report::error($sformatf("MRR result of group %0d channel %0d is %02h, expected %02h", g, victim,
                                      value[8 * (victim % 4) +: 8], mr13_value));
    end

    // A firmware kill ends the rebuild before any walk step
    env.kill_channel(victim);
    env.fw.poll(SF_REG_STATUS, sf_firmware::field(1, SF_REG_STATUS_REBUILD_BUSY_LSB), 0, 2000, "rebuild stop");
  endtask
endclass

function automatic sf_test_base sf_test_create_closure(string name);
  test_five_channel_ce      five_channel;
  test_leak_meets_charge    leak;
  test_log_third_lost       third_lost;
  test_demand_before_patrol demand_patrol;
  test_scrub_quiesce        quiesce;
  test_init_start_rebuild   init_start;
  test_rewind_retired_mrw   rewind;
  case (name)
    "test_five_channel_ce":      begin five_channel = new(); return five_channel; end
    "test_leak_meets_charge":    begin leak = new(); return leak; end
    "test_log_third_lost":       begin third_lost = new(); return third_lost; end
    "test_demand_before_patrol": begin demand_patrol = new(); return demand_patrol; end
    "test_scrub_quiesce":        begin quiesce = new(); return quiesce; end
    "test_init_start_rebuild":   begin init_start = new(); return init_start; end
    "test_rewind_retired_mrw":   begin rewind = new(); return rewind; end
    default: return null;
  endcase
endfunction
