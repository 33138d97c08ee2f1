// Return-slot floors, write-back batching and the full-rate mix

// Sequential reads and writes on every port at once, with the latency of every read kept
class sf_full_rate_mix;
  sf_tb_env  env;
  sf_axi_txn reads[$];
  int        feeders;
  bit        stop;
  int        queued = 16;

  function new(sf_tb_env env);
    this.env = env;
  endfunction

  // Port p reads lines p, p + 4, ... of one region and writes the same lines of another. Each
  // read of a port gets its own ID, so R order per ID adds no wait.
  task start(bit [39:0] read_base, bit [39:0] write_base, int lines, int read_limit);
    stop = 0;
    reads.delete();
    foreach (env.agent[p]) env.agent[p].max_reads = read_limit;
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < 2; w++) begin
        automatic int port  = p;
        automatic bit write = w;
        feeders++;
        fork
          begin
            for (int i = port; i < lines && !stop; i += 4) begin
              while ((write ? env.agent[port].aw_queue.size() : env.agent[port].ar_queue.size()) > queued)
                env.wait_cycles(1);
              if (write) void'(env.write_line(port, write_base + 40'(i), 8'(port), env.random_line_data()));
              else reads.push_back(env.read_line(port, read_base + 40'(i), 8'(i / 4)));
            end
            feeders--;
          end
        join_none
      end
    end
  endtask

  task finish();
    stop = 1;
    while (feeders != 0) env.wait_cycles(1);
    env.drain();
    foreach (env.agent[p]) env.agent[p].max_reads = PortReadDepth;
  endtask

  // Longest AR-to-first-R time the registers allow a read whose port keeps at most outstanding
  // reads, with maintenance steps taking share / 128 of the data bus. Four ports at 32 reads
  // never need more than the 128 return slots of a group, so no read waits for a slot.
  function int read_bound(int outstanding, int share, output string terms);
    timing_cfg_t t;
    int          entry;
    int          picks;
    int          batch;
    int          bank;
    int          data;
    int          port_r;
    t = env.tm.to_regs();

    // AR to the scheduler, behind the other three ports in the group arbiter
    entry = 2 + 3;

    // Past AGE_CAP the read wins the pick, but every older read of the group may also be past it,
    // and maintenance steps count as older than the cap
    picks = env.fw.age_cap + (4 * outstanding - 1) * 128 / (128 - share);

    // A write batch under way: host writes above the low watermark, every maintenance write-back
    // and both turnarounds
    batch = env.fw.wm_high - env.fw.wm_low + 24 + int'(t.rtw) + int'(t.wtr_l);

    // One refresh of the bank, then a row conflict: PRE, ACT and the column command
    bank = (env.dcfg.same_bank ? int'(t.rfcsb) : int'(t.rfc1)) + int'(t.rp) + 3 + int'(t.rcd);

    // Held by an unretired write to the line, alignment, decode and the return buffer
    data = env.fw.alert_window + ((env.fw.ca_window > env.fw.rd_lat_max) ? env.fw.ca_window : env.fw.rd_lat_max) +
           1 + 6 + 2;

    // The port's other reads ahead of it on R
    port_r = 2 * (outstanding - 1);

    terms = $sformatf("entry %0d + picks %0d + batch %0d + bank %0d + data %0d + R %0d", entry, picks, batch, bank,
                      data, port_r);
    return entry + picks + batch + bank + data + port_r;
  endfunction

  function void check_latency(int bound, string terms, string what);
    longint worst;
    longint total;
    longint latency;
    int     count;
    int     over;
    worst = 0;
    total = 0;
    count = 0;
    over  = 0;
    foreach (reads[i]) begin
      if (reads[i].dropped || reads[i].first_r_time < 0 || reads[i].accept_time < 0) continue;
      latency = reads[i].first_r_time - reads[i].accept_time;
      count++;
      total += latency;
      if (latency > worst) worst = latency;
      if (latency > longint'(bound)) begin
        over++;
        if (over <= 4)
          sf_tb_report::error($sformatf("%s: read of line %0h took %0d cycles from AR to the first R beat, bound %0d",
                                        what, reads[i].line, latency, bound));
      end
    end
    $display("%s: %0d reads, AR to first R mean %0.1f and max %0d cycles, bound %0d (%s), %0d over", what, count,
             (count > 0) ? real'(total) / real'(count) : 0.0, worst, bound, terms, over);
    if (count < reads.size())
      sf_tb_report::error($sformatf("%s: only %0d of %0d reads completed", what, count, reads.size()));
  endfunction
endclass

// Two ports hold RREADY low with their read tables full while the other two read random lines.
// The held ports can take the pool but never the floors, so the readers keep their floor rate.
class test_rb4_rready_low extends sf_test_base;
  localparam int Warmup = 800;
  localparam int Window = 4000;

  int  feeding;
  bit  stop_reads;

  function new();
    super.new("test_rb4_rready_low");
    watchdog = 200000;
  endfunction

  // Random lines with random IDs, at most 32 waiting behind the port's read table
  task start_reads(int port);
    feeding++;
    fork
      begin
        while (!stop_reads) begin
          while (env.agent[port].ar_queue.size() > 32 && !stop_reads) env.wait_cycles(1);
          if (!stop_reads) void'(env.read_line(port, pool[$urandom % pool.size()], 8'($urandom)));
        end
        feeding--;
      end
    join_none
  endtask

  task stop_all_reads();
    stop_reads = 1;
    while (feeding != 0) env.wait_cycles(1);
    stop_reads = 0;
  endtask

  // Lines per cycle each port completes over the window
  task read_rates(output real rate[4]);
    int done_before[4];
    env.wait_cycles(Warmup);
    foreach (env.agent[p]) done_before[p] = env.agent[p].reads_done;
    env.wait_cycles(Window);
    foreach (env.agent[p]) rate[p] = real'(env.agent[p].reads_done - done_before[p]) / real'(Window);
  endtask

  task body();
    int          held[2];
    int          readers[2];
    int          pick;
    real         alone[4];
    real         rate[4];
    real         expected;
    real         hold;
    timing_cfg_t t;
    sf_axi_txn   stalled[$];
    int          not_okay;

    // Floors and caps at their reset values
    env.fw.boot();
    env.fw.check(SF_REG_HOST_FLOOR, 32'h1010_1010, '1, "HOST_FLOOR");
    env.fw.check(SF_REG_HOST_CAP, 32'h5050_5050, '1, "HOST_CAP");
    set_backpressure(100, 0);
    make_pool(2048);
    depth = 48;
    prefill();

    // Which two ports hold RREADY low comes from the seed
    pick = int'($urandom % 6);
    case (pick)
      0: begin held = '{0, 1}; readers = '{2, 3}; end
      1: begin held = '{0, 2}; readers = '{1, 3}; end
      2: begin held = '{0, 3}; readers = '{1, 2}; end
      3: begin held = '{1, 2}; readers = '{0, 3}; end
      4: begin held = '{1, 3}; readers = '{0, 2}; end
      default: begin held = '{2, 3}; readers = '{0, 1}; end
    endcase
    sf_tb_report::info($sformatf("ports %0d and %0d hold RREADY low, ports %0d and %0d read", held[0], held[1],
                                 readers[0], readers[1]));

    // The readers alone first, for comparison
    foreach (readers[r]) start_reads(readers[r]);
    read_rates(alone);
    stop_all_reads();
    env.drain();

    // Held ports fill their read tables, which takes every pooled slot of both groups
    foreach (held[h]) begin
      env.agent[held[h]].rready_pct = 0;
      for (int i = 0; i < PortReadDepth + 8; i++)
        stalled.push_back(env.read_line(held[h], pool[$urandom % pool.size()], 8'($urandom)));
    end
    for (int i = 0; i < 2000 && (env.agent[held[0]].reads_open < PortReadDepth ||
                                 env.agent[held[1]].reads_open < PortReadDepth); i++)
      env.wait_cycles(1);
    foreach (held[h])
      if (env.agent[held[h]].reads_open != PortReadDepth)
        sf_tb_report::error($sformatf("port %0d with RREADY low has %0d reads accepted, %0d expected", held[h],
                                      env.agent[held[h]].reads_open, PortReadDepth));

    foreach (readers[r]) start_reads(readers[r]);
    read_rates(rate);

    // Little's law on the floor: a slot is held from the read leaving its table to its second R
    // beat, which unloaded is the closed-bank latency of the latency table plus one beat. The R
    // channel moves half a line per cycle, which caps what the floors of two groups could carry.
    t    = env.tm.to_regs();
    hold = real'(2 + 3 + int'(t.rcd) + ((env.fw.ca_window > env.dcfg.rd_lat[0]) ? env.fw.ca_window : env.dcfg.rd_lat[0]) +
                 1 + 6 + 2 + 1);
    expected = 2.0 * real'(env.fw.slot_floor[readers[0]]) / hold;
    if (expected > 0.5) expected = 0.5;
    $display("RB-4 readers at HOST_FLOOR %0d beside two ports with RREADY low: ports %0d and %0d read %0.3f and %0.3f lines per cycle (%0.3f and %0.3f with the other ports idle); floor rate min(0.5, 2 x %0d / %0.0f) = %0.3f, target 90%% = %0.3f",
             env.fw.slot_floor[readers[0]], readers[0], readers[1], rate[readers[0]], rate[readers[1]],
             alone[readers[0]], alone[readers[1]], env.fw.slot_floor[readers[0]], hold, expected, 0.9 * expected);
    foreach (readers[r])
      if (rate[readers[r]] < 0.9 * expected)
        sf_tb_report::error($sformatf("port %0d reads %0.3f lines per cycle beside two ports with RREADY low, floor rate %0.3f",
                                      readers[r], rate[readers[r]], expected));

    // Released, every held read returns its data
    stop_all_reads();
    foreach (held[h]) env.agent[held[h]].rready_pct = 100;
    env.drain(50000);
    not_okay = 0;
    foreach (stalled[i]) if (!stalled[i].done || stalled[i].resp != 2'b00) not_okay++;
    if (not_okay != 0)
      sf_tb_report::error($sformatf("%0d of %0d reads held behind RREADY did not complete with OKAY", not_okay,
                                    stalled.size()));
    sf_tb_report::info($sformatf("%0d held reads returned after RREADY rose", stalled.size() - not_okay));
  endtask
endclass

// Host writes to lines whose walk write-back is still waiting for a write batch. Host reads of
// other lines keep the groups in read mode, so write-backs collect until a batch takes them.
// Odd seeds add write-CRC and CA-parity errors on WRs while the races run.
class test_rb3_writeback_batch extends sf_rebuild_test_base;
  longint    span = 1024;
  bit        alerts;
  bit        target[bit [39:0]];
  bit        raced[bit [39:0]];
  int        wr_seen[bit [39:0]];
  longint    first_wr[bit [39:0]];
  sf_axi_txn race_write[bit [39:0]];
  bit [39:0] race_line[$];
  longint    race_due[$];
  bit        racing;
  int        races;
  int        race_delay = 192;
  int        share = 32;
  string     tag = "RB-3";
  longint    walk_rd[bit [39:0]];

  function new(string name = "test_rb3_writeback_batch");
    super.new(name);
    watchdog = 500000;
  endfunction

  function void configure();
    alerts = env.seed[0];
    if (alerts) random_alert_timing();
  endfunction

  // A RD of a walk line is a walk read, because the hosts only read other lines. Every WR of a
  // walk line is counted, walk write or host write.
  local function void watch_commands();
    phy_col_t   col;
    dram_addr_t addr;
    bit [39:0]  line;
    int         ref_chan;
    ref_chan = reference_channel(chan);
    if (ref_chan < 0) return;
    for (int g = 0; g < 2; g++) begin
      col = env.phy_vif[ref_chan].col[g];
      if (col.op != COL_RD && col.op != COL_WR) continue;
      addr      = '0;
      addr.rank = col.rank;
      addr.bg   = col.bg;
      addr.bank = col.bank;
      addr.col  = col.col;
      addr.row  = RowWidth'(env.phy[ref_chan].dimm[g].bank_row[col.rank][col.bg][col.bank]);
      line      = env.map.encode(1'(g), addr);
      if (!target.exists(line)) continue;
      if (col.op == COL_WR) begin
        if (!wr_seen.exists(line)) begin
          wr_seen[line]  = 0;
          first_wr[line] = env.now();
        end
        wr_seen[line]++;
        continue;
      end
      if (!racing || raced.exists(line) || $urandom % 2 == 0) continue;
      raced[line]   = 1;
      walk_rd[line] = env.now();
      races++;
      race_line.push_back(line);
      race_due.push_back(env.now() + longint'($urandom % race_delay));
    end
  endfunction

  local function void send_races();
    for (int i = race_line.size() - 1; i >= 0; i--) begin
      bit [39:0] line;
      if (race_due[i] > env.now()) continue;
      line             = race_line[i];
      stamped[line]    = stamped_data(line);
      race_write[line] = env.write_line(int'($urandom % 4), line, random_id(), stamped[line]);
      race_line.delete(i);
      race_due.delete(i);
    end
  endfunction

  // Outcome by the time from the walk read to the host write's B, in steps of 32 cycles
  function void report_delays();
    int    tally[16][3];
    int    bin;
    int    kind;
    string text;
    foreach (race_write[line]) begin
      if (!wr_seen.exists(line) || !walk_rd.exists(line) || race_write[line].b_time < 0) continue;
      bin = int'((race_write[line].b_time - walk_rd[line]) / 32);
      if (bin > 15) bin = 15;
      if (wr_seen[line] == 1) kind = 0;
      else if (first_wr[line] > race_write[line].b_time) kind = 1;
      else kind = 2;
      tally[bin][kind]++;
    end
    text = "";
    for (int b = 0; b < 16; b++)
      if (tally[b][0] + tally[b][1] + tally[b][2] != 0)
        text = {text, $sformatf(" %0d-%0d: %0d/%0d/%0d;", 32 * b, 32 * b + 31, tally[b][0], tally[b][1], tally[b][2])};
    $display("walk read to host B in cycles, races dropped/waiting/issued:%s", text);
  endfunction

  task body();
    int        victim;
    bit [39:0] walk_lines[$];
    bit [39:0] others[$];
    sf_axi_txn reads[$];
    int        dropped;
    int        waiting;
    int        behind;
    int        aimed;
    int        landed;
    int        bad;
    bit        hit;
    string     label;

    if (alerts) sf_tb_report::info(alert_timing());
    boot();

    // Every walk line of the span holds stamped data
    for (longint i = 0; i < span; i++) begin
      for (int g = 0; g < 2; g++) begin
        bit [39:0] line;
        line           = walk_line(g, i);
        target[line]   = 1;
        stamped[line]  = stamped_data(line);
        walk_lines.push_back(line);
        while (env.agent[int'(i % 4)].pending() > 48) env.wait_cycles(1);
        void'(env.write_line(int'(i % 4), line, random_id(), stamped[line]));
      end
    end
    env.drain();

    // Host reads go to lines outside the walk span
    make_pool(1024);
    foreach (pool[i]) begin
      int group;
      if (line_index(pool[i], group) >= span) others.push_back(pool[i]);
    end
    pool = others;
    prefill();

    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    check_values = 0;
    poll_gap     = 64;

    // A retry may leave a host write torn across the channels until it is sent again, which is
    // legal, so with alerts the stripes below the watermark are checked once the writes have
    // settled instead of as the watermark passes them
    if (alerts) begin
      start_watch();
      check_cap = 0;
    end

    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (joined && env.sys.rst_n && running) watch_commands();
        send_races();
      end
    join_none

    write_pct = 0;
    set_backpressure(100, 0);
    depth    = 40;
    id_count = 64;
    traffic_background(100000000);
    begin_rebuild(victim, share);
    wait_join();
    racing = 1;

    // Errors on WRs, walk writes and host writes alike, while the races run
    aimed  = 0;
    landed = 0;
    while (alerts && running && (walk_index(walk[0]) < span || walk_index(walk[1]) < span) && aimed < 24) begin
      aim(random_channel(), int'($urandom % 2), (aimed % 3 == 2) ? TargetWrite : TargetCrc, 400, hit);
      aimed++;
      if (hit) landed++;
      env.wait_cycles(150 + int'($urandom % 200));
    end
    wait_walk(span, 150000, "write-back races");
    racing = 0;
    while (race_line.size() != 0) env.wait_cycles(1);
    quiet();

    // A write-back that saw the host write before it entered the queue is dropped (one WR on the
    // line). One that entered first lands before the host write, either still waiting for its
    // batch when the host write was enqueued or already issued.
    dropped = 0;
    waiting = 0;
    behind  = 0;
    foreach (race_write[line]) begin
      if (!wr_seen.exists(line) || wr_seen[line] < 1) continue;
      if (wr_seen[line] == 1) dropped++;
      else if (first_wr[line] > race_write[line].b_time) waiting++;
      else behind++;
    end
    label = {tag, alerts ? " host writes racing walk write-backs with alerts" : " host writes racing walk write-backs"};
    $display("%s: %0d races, %0d write-backs dropped, %0d waiting in the write queue when the host write was enqueued, %0d already issued",
             label, races, dropped, waiting, behind);
    report_delays();
    if (alerts) begin
      $display("errors aimed at WRs while racing: %0d, %0d landed", aimed, landed);
      if (landed < 4) sf_tb_report::error($sformatf("only %0d errors landed on WRs", landed));
    end else begin
      if (dropped < 8) sf_tb_report::error($sformatf("only %0d races ended with a dropped write-back", dropped));
      if (waiting < 8)
        sf_tb_report::error($sformatf("only %0d host writes met a write-back waiting in the write queue", waiting));
    end

    // Whole stripes below the watermark, the newest host data on every raced line, and the rest
    // of the span unchanged
    for (int g = 0; g < 2; g++) begin
      longint upto;
      upto = walk_index(walk[g]);
      if (upto > span) upto = span;
      for (longint i = 0; i < upto; i++) begin
        dram_addr_t addr;
        addr = walk_addr(i);
        if (alerts) void'(line_complete(env.map.encode(1'(g), addr), g, addr, 1));
      end
    end
    check_pool_stored("after the races");
    foreach (walk_lines[i]) begin
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      reads.push_back(env.read_line(i % 4, walk_lines[i], random_id()));
    end
    env.drain(100000);
    bad = check_stamped(reads, "walk line after the races");
    sf_tb_report::info($sformatf("%0d of %0d walk lines read back with their newest host data", reads.size() - bad,
                                 reads.size()));
    report_walk("write-back races");
    stop_background();
    kill_rebuilding("end of test");
  endtask
endclass

// The full-rate mix beside a rebuild at SHARE 64
class test_rb2_full_rate_rebuild extends sf_rebuild_test_base;
  localparam int Lines  = 4096;
  localparam int Span   = 2000;
  localparam int Limit  = 32;

  function new();
    super.new("test_rb2_full_rate_rebuild");
    watchdog = 400000;
  endfunction

  task body();
    sf_full_rate_mix mix;
    int              victim;
    int              bound;
    string           terms;
    bit [31:0]       first[2];
    bit [31:0]       last[2];
    real             util[2];
    real             walked[2];

    boot();

    // Walk lines the run can reach are written, so no walk step reads UE
    fill_walk_region(2048);
    for (int i = 0; i < Lines; i++) begin
      while (env.agent[i % 4].pending() > 48) env.wait_cycles(1);
      void'(env.write_line(i % 4, 40'(i), 8'(i % 4), env.random_line_data()));
    end
    env.drain();

    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    check_values = 0;
    poll_gap     = 256;
    begin_rebuild(victim, 64);
    wait_join();

    mix   = new(env);
    bound = mix.read_bound(Limit, 64, terms);
    mix.start(0, Lines, Lines, Limit);
    env.wait_cycles(600);
    env.fw.read_walk(first);
    env.stats_clear();
    env.wait_cycles(Span);
    util[0] = env.utilization(0);
    util[1] = env.utilization(1);
    env.bus.report("RB-2 full rate beside a rebuild");
    env.bus.report_batches("RB-2 full rate beside a rebuild");
    env.fw.read_walk(last);
    for (int g = 0; g < 2; g++) walked[g] = real'(walk_index(last[g]) - walk_index(first[g])) / real'(Span);
    mix.finish();

    $display("RB-2 full rate beside a rebuild at SHARE 64, %0d reads per port at most: data bus %0.3f lines per cycle (group 0 %0.1f%%, group 1 %0.1f%%), target 1.70; walk %0.4f and %0.4f lines per cycle, SHARE / 256 = 0.2500",
             Limit, util[0] + util[1], 100.0 * util[0], 100.0 * util[1], walked[0], walked[1]);
    if (util[0] + util[1] < 1.7)
      sf_tb_report::error($sformatf("full-rate mix beside a rebuild moves %0.3f lines per cycle, below 85%% of the peak",
                                    util[0] + util[1]));
    mix.check_latency(bound, terms, "RB-2 full rate beside a rebuild");

    stop_background();
    kill_rebuilding("end of test");
  endtask
endclass

// The full-rate mix in row 512 of every bank, far from the rows the walk reads and writes, first
// alone and then beside a rebuild at SHARE 64
class test_rb2_full_rate_rebuild_far extends sf_rebuild_test_base;
  localparam int Lines  = 4096;
  localparam int Row    = 512;
  localparam int Warmup = 150;
  localparam int Span   = 1600;
  localparam int Limit  = 32;

  function new();
    super.new("test_rb2_full_rate_rebuild_far");
    watchdog = 400000;
  endfunction

  // Lines per cycle on both data buses over the window, and the share of cycles each bus is busy
  task run_mix(bit [39:0] base, output real util[2], input string what);
    sf_full_rate_mix mix;
    mix = new(env);
    mix.start(base, base + 40'(Lines), Lines, Limit);
    env.wait_cycles(Warmup);
    env.stats_clear();
    env.wait_cycles(Span);
    util[0] = env.utilization(0);
    util[1] = env.utilization(1);
    env.bus.report(what);
    env.bus.report_batches(what);
    mix.finish();
  endtask

  task body();
    sf_full_rate_mix mix;
    dram_addr_t      addr;
    bit [39:0]       base;
    int              victim;
    int              bound;
    string           terms;
    bit [31:0]       first[2];
    bit [31:0]       last[2];
    real             alone[2];
    real             util[2];
    real             walked[2];

    boot();

    // Row 512 of every bank holds lines base to base + 8191 with the reset map. The mix reads
    // the lower half and writes the upper half.
    addr     = '0;
    addr.row = RowWidth'(Row);
    base     = env.map.encode(0, addr);
    fill_walk_region(2048);
    for (int i = 0; i < Lines; i++) begin
      while (env.agent[i % 4].pending() > 48) env.wait_cycles(1);
      void'(env.write_line(i % 4, base + 40'(i), 8'(i % 4), env.random_line_data()));
    end
    env.drain();

    // The mix alone
    run_mix(base, alone, "RB-2 far rows alone");
    $display("RB-2 far rows without a rebuild, %0d reads per port at most: data bus %0.3f lines per cycle (group 0 %0.1f%%, group 1 %0.1f%% busy)",
             Limit, alone[0] + alone[1], 100.0 * alone[0], 100.0 * alone[1]);

    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    check_values = 0;
    poll_gap     = 256;
    begin_rebuild(victim, 64);
    wait_join();

    // The same mix beside the walk
    mix   = new(env);
    bound = mix.read_bound(Limit, 64, terms);
    mix.start(base, base + 40'(Lines), Lines, Limit);
    env.wait_cycles(Warmup);
    env.fw.read_walk(first);
    env.stats_clear();
    env.wait_cycles(Span);
    util[0] = env.utilization(0);
    util[1] = env.utilization(1);
    env.bus.report("RB-2 far rows beside a rebuild");
    env.bus.report_batches("RB-2 far rows beside a rebuild");
    env.fw.read_walk(last);
    for (int g = 0; g < 2; g++) walked[g] = real'(walk_index(last[g]) - walk_index(first[g])) / real'(Span);
    mix.finish();

    $display("RB-2 far rows beside a rebuild at SHARE 64, %0d reads per port at most: data bus %0.3f lines per cycle (group 0 %0.1f%%, group 1 %0.1f%% busy), target 1.70; walk %0.4f and %0.4f lines per cycle, SHARE / 256 = 0.2500",
             Limit, util[0] + util[1], 100.0 * util[0], 100.0 * util[1], walked[0], walked[1]);
    if (util[0] + util[1] < 1.7)
      sf_tb_report::error($sformatf("full-rate mix in far rows beside a rebuild moves %0.3f lines per cycle, below 85%% of the peak",
                                    util[0] + util[1]));
    mix.check_latency(bound, terms, "RB-2 far rows beside a rebuild");

    stop_background();
    kill_rebuilding("end of test");
  endtask
endclass

// Random lines across rows at full rate beside a walk at SHARE 64, hosts reading and then
// reading and writing half and half
class test_rebuild_share_random extends sf_rebuild_test_base;
  localparam int Share  = 64;
  localparam int Lines  = 2048;
  localparam int Queued = 16;
  localparam int Warmup = 1000;
  localparam int Window = 4000;

  int  feeding;
  bit  stop_feed;

  function new();
    super.new("test_rebuild_share_random");
    watchdog = 400000;
  endfunction

  // Each port keeps Queued requests waiting behind its outstanding limits, write_pct of them writes
  task start_feed();
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      feeding++;
      fork
        begin
          bit [39:0] line;
          while (!stop_feed) begin
            while (env.agent[port].ar_queue.size() + env.agent[port].aw_queue.size() >= Queued && !stop_feed)
              env.wait_cycles(1);
            if (stop_feed) break;
            line = pool[$urandom % pool.size()];
            if (($urandom % 100) < write_pct) void'(env.write_line(port, line, random_id(), env.random_line_data()));
            else void'(env.read_line(port, line, random_id()));
          end
          feeding--;
        end
      join_none
    end
  endtask

  task stop_all();
    stop_feed = 1;
    while (feeding != 0) env.wait_cycles(1);
    stop_feed = 0;
  endtask

  // Walk rate and bus use over one window, checked against the share and 80%
  task window(string what);
    bit [31:0] first[2];
    bit [31:0] last[2];
    longint    t0;
    real       target;
    real       rate[2];
    real       util[2];
    env.wait_cycles(Warmup);
    env.fw.read_walk(first);
    t0 = env.now();
    env.stats_clear();
    blocked_open();
    env.wait_cycles(Window);
    blocked_close();
    env.fw.read_walk(last);
    target = real'(Share) / 256.0;
    for (int g = 0; g < 2; g++) begin
      rate[g] = real'(walk_index(last[g]) - walk_index(first[g])) / real'(env.now() - t0);
      util[g] = env.utilization(g);
    end
    $display("SHARE %0d, random lines across rows, %s: walk %0.4f and %0.4f lines per cycle, target %0.4f (SHARE / 256), data bus %0.1f%% and %0.1f%% busy, target 80%%",
             Share, what, rate[0], rate[1], target, 100.0 * util[0], 100.0 * util[1]);
    env.bus.report($sformatf("SHARE %0d walking, %s", Share, what));
    env.bus.report_batches($sformatf("SHARE %0d walking, %s", Share, what));
    blocked_report($sformatf("SHARE %0d walking, %s", Share, what));
    for (int g = 0; g < 2; g++) begin
      if (rate[g] < 0.95 * target || rate[g] > 1.05 * target)
        sf_tb_report::error($sformatf("%s: group %0d walks %0.4f lines per cycle, more than 5%% from %0.4f", what, g,
                                      rate[g], target));
      if (util[g] < 0.8)
        sf_tb_report::error($sformatf("%s: group %0d data bus %0.1f%% busy while the walk runs, below 80%%", what, g,
                                      100.0 * util[g]));
    end
  endtask

  task body();
    int victim;

    boot();
    fill_walk_region(longint'(3 * Warmup + 2 * Window) * Share / 256 + 2048);
    make_pool(Lines);
    prefill();
    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    check_values = 0;
    poll_gap     = 256;

    set_backpressure(100, 0);
    id_count  = 64;
    write_pct = 0;
    start_feed();
    env.wait_cycles(Warmup);
    env.stats_clear();
    env.wait_cycles(Window);
    $display("random lines across rows, hosts reading alone: data bus %0.1f%% and %0.1f%% busy", 100.0 * env.utilization(0),
             100.0 * env.utilization(1));

    begin_rebuild(victim, Share);
    wait_join();
    window("hosts reading");
    write_pct = 50;
    window("hosts reading and writing half and half");
    stop_all();

    stop_background();
    kill_rebuilding("end of test");
    quiet();
  endtask
endclass

// test_rebuild_share at SHARE 64 with the hosts reading and writing half and half
class test_rebuild_share_mix extends test_rebuild_share;
  function new();
    super.new("test_rebuild_share_mix");
    shares      = '{64};
    host_writes = 50;
  endfunction
endclass

function automatic sf_test_base sf_test_create_batch(string name);
  test_rb4_rready_low        rready_low;
  test_rb3_writeback_batch   writeback_batch;
  test_rb2_full_rate_rebuild full_rate_rebuild;
  test_rebuild_share_mix     share_mix;
  test_rb2_full_rate_rebuild_far full_rate_far;
  test_rebuild_share_random  share_random;
  case (name)
    "test_rb4_rready_low":        begin rready_low = new(); return rready_low; end
    "test_rb3_writeback_batch":   begin writeback_batch = new(); return writeback_batch; end
    "test_rb2_full_rate_rebuild": begin full_rate_rebuild = new(); return full_rate_rebuild; end
    "test_rebuild_share_mix":     begin share_mix = new(); return share_mix; end
    "test_rb2_full_rate_rebuild_far": begin full_rate_far = new(); return full_rate_far; end
    "test_rebuild_share_random":  begin share_random = new(); return share_random; end
    default: return null;
  endcase
endfunction
