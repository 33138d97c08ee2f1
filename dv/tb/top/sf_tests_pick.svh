// Pick cases: urgent refresh under row hits, a hit behind a miss of its bank, a rank switch

// Reads on each port over its own list of lines, round and round, until halted
class sf_pick_stream;
  sf_tb_env  env;
  bit [39:0] lines[4][$];
  int        depth = 200;
  int        ids   = 4;
  bit        stop;
  int        running;
  longint    sent;

  // A port sends at most pace_reads reads every pace_cycles cycles, or at its full rate at 0
  int        pace_reads;
  int        pace_cycles;

  // AR handshake to first R beat of the stream's reads
  sf_axi_txn open_reads[$];
  longint    answered;
  longint    latency_sum;
  longint    latency_max;
  bit        timing;

  function new(sf_tb_env env);
    this.env = env;
  endfunction

  // One row of a bank index in every bank group of both groups, columns outermost, so the
  // port's reads go round the bank groups and groups in turn
  function void add_row(int port, int rank, int bank, int row, int first_col, int cols);
    dram_addr_t addr;
    for (int c = first_col; c < first_col + cols; c++) begin
      for (int bg = 0; bg < (1 << int'(env.map.pop.bg_log2)); bg++) begin
        for (int g = 0; g < 2; g++) begin
          addr      = '0;
          addr.rank = RankWidth'(rank);
          addr.bg   = BgWidth'(bg);
          addr.bank = BankWidth'(bank);
          addr.row  = RowWidth'(row);
          addr.col  = ColWidth'(c);
          lines[port].push_back(env.map.encode(1'(g), addr));
        end
      end
    end
  endfunction

  // Every line written once, so every read has data to check
  task prefill();
    int longest;
    longest = 0;
    foreach (lines[p]) if (lines[p].size() > longest) longest = lines[p].size();
    for (int i = 0; i < longest; i++) begin
      for (int p = 0; p < 4; p++) begin
        if (i >= lines[p].size()) continue;
        while (env.agent[p].pending() > 48) env.wait_cycles(1);
        void'(env.write_line(p, lines[p][i], 8'(p), env.random_line_data()));
      end
    end
    env.drain();
  endtask

  task start();
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      if (lines[port].size() == 0) continue;
      running++;
      fork
        begin
          int index;
          int credit;
          index  = 0;
          credit = 0;
          while (!stop) begin
            while (env.agent[port].pending() > depth && !stop) env.wait_cycles(1);
            if (stop) break;
            open_reads.push_back(env.read_line(port, lines[port][index], 8'(16 * port + index % ids)));
            sent++;
            index = (index + 1) % lines[port].size();
            if (pace_reads > 0) begin
              credit += pace_cycles;
              while (credit >= pace_reads && !stop) begin
                env.wait_cycles(1);
                credit -= pace_reads;
              end
            end
          end
          running--;
        end
      join_none
    end
    if (!timing) begin
      timing = 1;
      fork
        forever begin
          env.wait_cycles(64);
          collect();
        end
      join_none
    end
  endtask

  function void collect();
    sf_axi_txn read;
    longint    latency;
    while (open_reads.size() != 0 && open_reads[0].done) begin
      read    = open_reads.pop_front();
      latency = read.first_r_time - read.accept_time;
      answered++;
      latency_sum += latency;
      if (latency > latency_max) latency_max = latency;
    end
  endfunction

  function string latency_summary();
    collect();
    return $sformatf("%0d stream reads answered, AR handshake to first R beat %0.1f cycles on average and %0d at most",
                     answered, answered > 0 ? real'(latency_sum) / real'(answered) : 0.0, latency_max);
  endfunction

  task halt();
    stop = 1;
    while (running != 0) env.wait_cycles(1);
    stop = 0;
  endtask
endclass

// Open-page row hits spread so that each of the 64 banks gets a read about every 32 cycles and
// seldom holds two, for several refresh intervals. Refresh must still reach POSTPONE_MAX and no
// further, on the PHY and in every DIMM. Seeds 1 to 4 take POSTPONE_MAX 1, 4, 8 and 2, odd seeds
// same-bank refresh and even seeds all-bank refresh.
class test_pick_urgent_hits extends sf_param_test_base;
  localparam int Columns = 32;

  // Nine reads every 20 cycles per port is 0.9 lines per cycle per group, a little under what
  // the data bus takes, so the queue drains between refreshes and a read seldom finds another
  // in its bank
  int pace_reads  = 9;
  int pace_cycles = 20;

  sf_refresh_watch refresh;
  sf_pick_stream   stream;

  function new();
    super.new("test_pick_urgent_hits");
    watchdog = 2000000;
  endfunction

  function void configure();
    int limits[4] = '{1, 4, 8, 2};
    env.dcfg.postpone_max = limits[(env.seed - 1) % 4];
    env.dcfg.same_bank    = env.seed % 2;
    env.fw.page_policy    = 0;
  endfunction

  task body();
    int     refi;
    int     intervals;
    int     owed;
    int     refs;
    longint start;
    longint bursts[2];
    longint acts[2];
    real    util[2];
    real    pending[2];
    string  mode;

    env.fw.boot();
    refi    = int'(env.tm.to_regs().refi);
    refresh = new(env.dcfg.postpone_max, refi, env.dcfg.same_bank ? env.dcfg.banks() : 1);
    refresh.enable_time = env.now();
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n)
          for (int g = 0; g < 2; g++) refresh.sample(g, env.phy_vif[reference_channel()].row[g], env.now());
      end
    join_none

    // Port p reads bank index p of one row in every bank group of both groups
    stream = new(env);
    void'($value$plusargs("PACE_READS=%d", pace_reads));
    void'($value$plusargs("PACE_CYCLES=%d", pace_cycles));
    stream.pace_reads  = pace_reads;
    stream.pace_cycles = pace_cycles;
    for (int p = 0; p < 4; p++)
      stream.add_row(p, 0, p, 1 + int'($urandom % ((1 << env.dcfg.row_bits) - 1)), 0, Columns);
    set_backpressure(100, 0);
    stream.prefill();

    // Pulled-in refreshes are paid back first, then the stream takes each rank to its limit
    intervals = env.dcfg.postpone_max + env.dcfg.pullin_max + 6;
    start     = env.now();
    stream.start();
    env.wait_cycles(200);
    env.rd_acct.clear();
    env.rd_acct.enabled = 1;
    measure(intervals * refi, util);
    env.rd_acct.enabled = 0;
    for (int g = 0; g < 2; g++) begin
      bursts[g]  = env.bus_busy[g];
      acts[g]    = env.row_ops[g][int'(ROW_ACT)];
      pending[g] = env.rd_acct.mean(env.rd_acct.pending_sum[g]);
    end
    stream.halt();
    env.drain();

    owed = 0;
    refs = 0;
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        if (!env.in_service[c]) continue;
        if (env.phy[c].dimm[g].max_ref_owed > owed) owed = env.phy[c].dimm[g].max_ref_owed;
        if (c == reference_channel()) refs += env.phy[c].dimm[g].ref_count[0];
      end
    end
    mode = env.dcfg.same_bank ? "same-bank" : "all-bank";
    $display("row hits under urgent refresh, %0s refresh, REFI %0d, POSTPONE_MAX %0d, PULLIN_MAX %0d, each port pacing %0d reads per %0d cycles: %0d reads over %0d cycles, %0d of them in the %0d-cycle window",
             mode, refi, env.dcfg.postpone_max, env.dcfg.pullin_max, pace_reads, pace_cycles, stream.sent,
             env.now() - start, bursts[0] + bursts[1], intervals * refi);
    $display("%s", stream.latency_summary());
    for (int g = 0; g < 2; g++)
      $display("group %0d: data bus %s busy, %0d ACTs for %0d read bursts (%s of reads needed no ACT), %0.1f reads pending in the queue on average",
               g, percent(util[g]), acts[g], bursts[g],
               percent(bursts[g] > 0 ? 1.0 - real'(acts[g]) / real'(bursts[g]) : 0.0), pending[g]);
    $display("refresh: %s; largest DIMM refresh count %0d against POSTPONE_MAX + 1 = %0d, %0d REF commands on the reference channel",
             refresh.summary(), owed, env.dcfg.postpone_max + 1, refs);

    if (owed > env.dcfg.postpone_max + 1)
      sf_tb_report::error($sformatf("a DIMM owed %0d refreshes, above POSTPONE_MAX + 1", owed));
    if (refresh.over_limit != 0)
      sf_tb_report::error($sformatf("%0d refreshes went out with more than POSTPONE_MAX owed", refresh.over_limit));
    if (refresh.at_limit[0] == 0 || refresh.at_limit[1] == 0)
      sf_tb_report::error("the stream never took a group's rank to POSTPONE_MAX, so the urgent case was not reached");
    if (refs == 0) sf_tb_report::error("no refresh under the stream");
  endtask
endclass

// A read R0 to a bank open on another row, then a read R1 that hits the open row 0 to 3
// cycles later on another port. In the second phase R0 is a patrol read, and R1 is sent at a
// sweep of offsets around the step's arrival, which the RD of the step before gives. Every
// RD must find its bank open on its row (the DIMM model flags a column command to a closed
// bank), and every read returns its data.
class test_pick_hit_behind_miss extends sf_scrub_test_base;
  localparam int Columns        = 4;
  localparam int HostTrials     = 96;
  localparam int Interval       = 128;
  localparam int FirstTrialStep = 33;
  localparam int SweepLow       = -24;
  localparam int SweepHigh      = -4;
  localparam int SweepRounds    = 4;
  localparam int Region         = 256;

  // Two rows of every bank of rank 0, by group, bank group and bank
  int        open_row[2][8][4];
  int        miss_row[2][8][4];

  // Host trials by gap between the AR handshakes of R0 and R1
  int        gap_trials[4];
  int        gap_hits[4];
  int        gap_first[4];

  // Patrol phase: RD cycle of each step and of each host line, by group
  longint    patrol_rd[2][int];
  longint    host_rd[2][bit [39:0]];
  bit        watching;
  int        sweep_trials[2][int];
  int        sweep_hits[2][int];
  int        sweep_first[2][int];
  int        late_opens;
  longint    period_min = 1 << 30;
  longint    period_max;

  function new();
    super.new("test_pick_hit_behind_miss");
    watchdog = 1000000;
  endfunction

  function void configure();
    env.fw.page_policy     = 0;
    env.fw.patrol_interval = Interval;
  endfunction

  function bit [39:0] line_at(int group, int bg, int bank, int row, int col);
    dram_addr_t addr;
    addr      = '0;
    addr.bg   = BgWidth'(bg);
    addr.bank = BankWidth'(bank);
    addr.row  = RowWidth'(row);
    addr.col  = ColWidth'(col);
    return env.map.encode(1'(group), addr);
  endfunction

  // Bank open on the row as the DIMM model of the first channel in service holds it
  function bit row_open(int group, int bg, int bank, int row);
    sf_dimm_model dimm;
    dimm = env.phy[reference_channel(-1)].dimm[group];
    return dimm.bank_open[0][bg][bank] && dimm.bank_row[0][bg][bank] == row;
  endfunction

  // Two nonzero rows per bank, because patrol reads row 0 first, and their lines written
  task prepare_rows();
    int rows;
    rows = 1 << env.dcfg.row_bits;
    pool.delete();
    for (int g = 0; g < 2; g++) begin
      for (int bg = 0; bg < 8; bg++) begin
        for (int b = 0; b < 4; b++) begin
          open_row[g][bg][b] = 1 + int'($urandom % (rows - 1));
          do miss_row[g][bg][b] = 1 + int'($urandom % (rows - 1)); while (miss_row[g][bg][b] == open_row[g][bg][b]);
          for (int c = 0; c < Columns; c++) begin
            pool.push_back(line_at(g, bg, b, open_row[g][bg][b], c));
            pool.push_back(line_at(g, bg, b, miss_row[g][bg][b], c));
          end
        end
      end
    end
    prefill();
  endtask

  // Host R0 and R1 of one group, on that group's two ports, one bank after another
  task host_trials(int group);
    int        order[$];
    int        bank;
    int        bg;
    int        gap;
    int        first_port;
    bit        hit;
    sf_axi_txn opener;
    sf_axi_txn miss;
    sf_axi_txn behind;
    for (int t = 0; t < HostTrials; t++) begin
      if (order.size() == 0) begin
        for (int i = 0; i < 32; i++) order.push_back(i);
        order.shuffle();
      end
      bank       = order.pop_front();
      bg         = bank % 8;
      bank       = bank / 8;
      gap        = int'($urandom % 4);
      first_port = 2 * group + int'($urandom % 2);

      opener = env.read_line(first_port, line_at(group, bg, bank, open_row[group][bg][bank], int'($urandom % Columns)),
                             8'h40);
      env.wait_done(opener, 5000);
      env.wait_cycles(int'($urandom % 41));

      miss = env.read_line(first_port, line_at(group, bg, bank, miss_row[group][bg][bank], int'($urandom % Columns)),
                           8'h41);
      if (gap > 0) env.wait_cycles(gap);
      behind = env.read_line(first_port ^ 1,
                             line_at(group, bg, bank, open_row[group][bg][bank], int'($urandom % Columns)), 8'h42);
      while (behind.accept_time < 0) env.wait_cycles(1);
      hit = row_open(group, bg, bank, open_row[group][bg][bank]);
      env.wait_done(miss, 5000);
      env.wait_done(behind, 5000);
      env.wait_cycles(2);

      gap = int'(behind.accept_time - miss.accept_time);
      if (gap < 0 || gap > 3) begin
        sf_tb_report::error($sformatf("host trial in group %0d: R1 accepted %0d cycles after R0, 0 to 3 intended",
                                      group, gap));
        continue;
      end
      gap_trials[gap]++;
      if (hit) gap_hits[gap]++;
      if (host_rd[group].exists(behind.line) && host_rd[group].exists(miss.line) &&
          host_rd[group][behind.line] < host_rd[group][miss.line])
        gap_first[gap]++;
    end
  endtask

  // Patrol reads of row 0 and host reads of other rows, as the first channel in service sees them
  local function void watch();
    int         chan;
    phy_col_t   col;
    bit [39:0]  line;
    int         index;
    chan = reference_channel(-1);
    for (int g = 0; g < 2; g++) begin
      col = env.phy_vif[chan].col[g];
      if (col.op != COL_RD) continue;
      if (env.phy[chan].dimm[g].bank_row[col.rank][col.bg][col.bank] == 0) begin
        index = int'(col.bg) + 8 * (int'(col.bank) + 4 * int'(col.col));
        if (!patrol_rd[g].exists(index)) patrol_rd[g][index] = env.now();
      end else begin
        line = sf_col_line(env, chan, g, col);
        host_rd[g][line] = env.now();
      end
    end
  endfunction

  // Trials on odd steps, whose bank groups are odd. The even steps before them hit row 0,
  // which their bank kept open since the step 32 before, so their RD is a fixed time after
  // the step and sets the clock for the next one.
  task patrol_trials(int group);
    int         step;
    int         offset;
    int         port;
    bit         hit;
    longint     anchor;
    longint     start;
    longint     limit;
    dram_addr_t addr;
    bit [39:0]  line;
    sf_axi_txn  opener;
    sf_axi_txn  behind;
    for (int t = 0; t < SweepRounds * (SweepHigh - SweepLow + 1); t++) begin
      step   = FirstTrialStep + 2 * t;
      offset = SweepLow + t % (SweepHigh - SweepLow + 1);
      port   = 2 * group + t % 2;
      addr   = patrol_addr(step);

      // The first trial waits for the steps of the first round too
      start = env.now();
      limit = (t == 0) ? (FirstTrialStep + 8) * Interval : 8 * Interval;
      while (!patrol_rd[group].exists(step - 1) && env.now() - start < limit) env.wait_cycles(1);
      if (!patrol_rd[group].exists(step - 1)) begin
        sf_tb_report::error($sformatf("group %0d: no patrol read of step %0d within %0d cycles", group, step - 1,
                                      limit));
        return;
      end
      anchor = patrol_rd[group][step - 1];
      if (patrol_rd[group].exists(step - 3)) begin
        if (anchor - patrol_rd[group][step - 3] < period_min) period_min = anchor - patrol_rd[group][step - 3];
        if (anchor - patrol_rd[group][step - 3] > period_max) period_max = anchor - patrol_rd[group][step - 3];
      end

      opener = env.read_line(port ^ 1, line_at(group, int'(addr.bg), int'(addr.bank),
                                               open_row[group][addr.bg][addr.bank], 0), 8'h50);
      env.wait_done(opener, 5000);

      // Queued one cycle ahead, the agent drives AR in the next cycle and the handshake follows
      while (env.now() < anchor + Interval + offset - 1) env.wait_cycles(1);
      if (env.now() > anchor + Interval + offset - 1) late_opens++;
      line   = line_at(group, int'(addr.bg), int'(addr.bank), open_row[group][addr.bg][addr.bank], 1 + t % (Columns - 1));
      behind = env.read_line(port, line, 8'h51);
      while (behind.accept_time < 0) env.wait_cycles(1);
      hit = row_open(group, int'(addr.bg), int'(addr.bank), open_row[group][addr.bg][addr.bank]);
      env.wait_done(behind, 5000);
      start = env.now();
      while (!patrol_rd[group].exists(step) && env.now() - start < 4 * Interval) env.wait_cycles(1);

      sweep_trials[group][offset]++;
      if (hit) sweep_hits[group][offset]++;
      if (patrol_rd[group].exists(step) && host_rd[group].exists(line) && host_rd[group][line] < patrol_rd[group][step])
        sweep_first[group][offset]++;
    end
  endtask

  task body();
    int    hits;
    int    trials;
    bit    both[2];
    string text;

    env.fw.boot();
    make_region(Region);
    prefill();
    prepare_rows();
    set_backpressure(100, 0);

    watching = 1;
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (watching && env.sys.rst_n) watch();
      end
    join_none

    // R0 and R1 from the hosts
    fork
      host_trials(0);
      host_trials(1);
    join
    hits   = 0;
    trials = 0;
    for (int gap = 0; gap < 4; gap++) begin
      $display("host R0 then R1 %0d cycles later: %0d trials, %0d with R1 meeting its row open at its AR handshake, %0d with the RD of R1 first",
               gap, gap_trials[gap], gap_hits[gap], gap_first[gap]);
      hits   += gap_hits[gap];
      trials += gap_trials[gap];
      if (gap_hits[gap] < gap_trials[gap] / 2 || gap_trials[gap] == 0)
        sf_tb_report::error($sformatf("gap %0d: R1 met its row open in %0d of %0d trials, too few to test the case",
                                      gap, gap_hits[gap], gap_trials[gap]));
    end
    if (trials != 2 * HostTrials) sf_tb_report::error($sformatf("%0d of %0d host trials counted", trials, 2 * HostTrials));

    // R0 from patrol
    env.fw.patrol = 1;
    env.fw.set_ras_ctrl();
    fork
      patrol_trials(0);
      patrol_trials(1);
    join
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    env.drain();
    env.fw.wait_idle();
    watching = 0;

    $display("patrol steps every %0d cycles: %0d and %0d patrol reads seen, %0d to %0d cycles between the RDs of the even steps before two trials",
             Interval, patrol_rd[0].size(), patrol_rd[1].size(), period_min, period_max);
    for (int g = 0; g < 2; g++) begin
      text = "";
      for (int offset = SweepLow; offset <= SweepHigh; offset++)
        text = {text, $sformatf(" %0d:%0d/%0d/%0d", offset, sweep_trials[g][offset], sweep_hits[g][offset],
                                sweep_first[g][offset])};
      $display("group %0d, R1 handshake at the RD of the step before plus INTERVAL plus offset, offset:trials/row open at the handshake/RD of R1 first%s",
               g, text);
      both[g] = 0;
      for (int offset = SweepLow; offset <= SweepHigh; offset++)
        for (int other = SweepLow; other <= SweepHigh; other++)
          if (sweep_first[g][offset] > 0 && sweep_trials[g][other] > sweep_first[g][other] &&
              sweep_hits[g][other] > 0)
            both[g] = 1;
      if (!both[g])
        sf_tb_report::error($sformatf("group %0d: the sweep never put R1 both before and after the patrol read", g));
    end
    if (late_opens > 0)
      sf_tb_report::info($sformatf("%0d patrol trials sent R1 later than planned, after a slow opening read",
                                   late_opens));
  endtask
endclass

// Rank 0 takes a read stream over all its bank groups on all four ports. Odd seeds send a host
// read to rank 1 now and then, whose RD must go out within AGE_CAP + 512 cycles of its AR
// handshake. Even seeds rebuild a channel on two ranks of eight bank groups of one bank with two
// rows, below the specified ROW_BITS range, so the walk reaches rank 1 within the run. Its
// progress there must be within 5% of SHARE / 256 lines per cycle, as in rank 0.
class test_pick_rank_switch extends sf_rebuild_test_base;
  localparam int Probes     = 6;
  localparam int ProbeLimit = 20000;
  localparam int ProbeGap   = 600;
  localparam int Share      = 64;
  localparam int Window     = 3000;
  localparam int Columns    = 32;

  sf_pick_stream stream;
  sf_zero_fill   zero;
  bit            walk_case;

  // RD cycles of rank 1 by group, as the first channel in service sees them
  longint        rank1_rd[2][$];
  longint        waits[$];
  int            unanswered;
  bit            starved;

  function new();
    super.new("test_pick_rank_switch");
    watchdog = 2000000;
  endfunction

  function void configure();
    walk_case          = (env.seed % 2 == 0);
    env.dcfg.two_ranks = 1;
    env.fw.page_policy = 0;
    if (walk_case) begin
      env.dcfg.bank_log2 = 0;
      env.dcfg.row_bits  = 1;
      zero = new(env.code);
      for (int c = 0; c < 5; c++)
        for (int g = 0; g < 2; g++) env.phy[c].dimm[g].fill = zero;
    end
    env.map.set_layout(env.dcfg.pop(), 0);
  endfunction

  local function void watch_rank1();
    int       chan;
    phy_col_t col;
    chan = reference_channel(this.chan);
    if (chan < 0) return;
    for (int g = 0; g < 2; g++) begin
      col = env.phy_vif[chan].col[g];
      if (col.op == COL_RD && col.rank == 1) rank1_rd[g].push_back(env.now());
    end
  endfunction

  function longint rd_after(int group, longint since);
    foreach (rank1_rd[group][i]) if (rank1_rd[group][i] >= since) return rank1_rd[group][i];
    return -1;
  endfunction

  // One rank-1 read at a time in the group, each after the one before has returned
  task probe(int group, bit [39:0] lines[$]);
    longint bound;
    longint rd;
    longint halted;
    sf_axi_txn read;
    bound = longint'(env.fw.age_cap) + 512;
    foreach (lines[i]) begin
      if (starved) return;
      read = env.read_line((2 * group + i) % 4, lines[i], 8'hE0 + 8'(i));
      while (read.accept_time < 0) env.wait_cycles(1);
      rd = -1;
      while (rd < 0 && env.now() - read.accept_time < ProbeLimit) begin
        env.wait_cycles(1);
        rd = rd_after(group, read.accept_time);
      end
      if (rd < 0) begin
        unanswered++;
        starved = 1;
        sf_tb_report::error($sformatf("group %0d rank-1 read %0d: no RD within %0d cycles of its AR handshake while rank 0 streams, bound AGE_CAP + 512 = %0d",
                                      group, i, ProbeLimit, bound));
        halted = env.now();
        stream.stop = 1;
        env.wait_done(read, 20000);
        $display("group %0d rank-1 read %0d: RD %0d cycles after the stream stopped, first R beat %0d cycles after its AR handshake",
                 group, i, rd_after(group, read.accept_time) - halted, read.first_r_time - read.accept_time);
        return;
      end
      env.wait_done(read, ProbeLimit);
      waits.push_back(rd - read.accept_time);
      $display("group %0d rank-1 read %0d: RD %0d cycles and first R beat %0d cycles after its AR handshake, bound on the RD AGE_CAP + 512 = %0d",
               group, i, rd - read.accept_time, read.first_r_time - read.accept_time, bound);
      if (rd - read.accept_time > bound)
        sf_tb_report::error($sformatf("group %0d rank-1 read %0d: RD %0d cycles after its AR handshake, %0d past AGE_CAP + 512",
                                      group, i, rd - read.accept_time, rd - read.accept_time - bound));
      env.wait_cycles(ProbeGap);
    end
  endtask

  task probe_case();
    bit [39:0]  lines[2][$];
    dram_addr_t addr;
    longint     longest;

    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n) watch_rank1();
      end
    join_none
    for (int p = 0; p < 4; p++)
      stream.add_row(p, 0, p, int'($urandom) & int'(env.map.row_mask()), 0, Columns);
    for (int g = 0; g < 2; g++) begin
      for (int i = 0; i < Probes; i++) begin
        addr      = '0;
        addr.rank = 1;
        addr.bg   = BgWidth'($urandom);
        addr.bank = BankWidth'($urandom);
        addr.row  = RowWidth'($urandom) & env.map.row_mask();
        addr.col  = ColWidth'($urandom);
        lines[g].push_back(env.map.encode(1'(g), addr));
        void'(env.write_line(i % 4, lines[g][i], 8'h70, env.random_line_data()));
      end
    end
    stream.prefill();

    stream.start();
    env.wait_cycles(2000);
    fork
      probe(0, lines[0]);
      probe(1, lines[1]);
    join
    stream.halt();
    env.drain();

    longest = 0;
    foreach (waits[i]) if (waits[i] > longest) longest = waits[i];
    $display("rank-1 reads behind the rank-0 stream: %0d answered within %0d cycles, longest AR to RD %0d cycles, %0d without a RD while the stream ran; %s",
             waits.size(), ProbeLimit, longest, unanswered, stream.latency_summary());
  endtask

  // Walk rate of both groups over a window, in lines per cycle
  task walk_rate(string what, output real rate[2], output real util[2]);
    bit [31:0] first[2];
    bit [31:0] last[2];
    longint    t0;
    env.fw.read_walk(first);
    t0 = env.now();
    env.stats_clear();
    blocked_open();
    env.wait_cycles(Window);
    blocked_close();
    env.fw.read_walk(last);
    for (int g = 0; g < 2; g++) begin
      rate[g] = real'(walk_index(last[g]) - walk_index(first[g])) / real'(env.now() - t0);
      util[g] = env.utilization(g);
    end
    $display("walk in %s at SHARE %0d: %0.4f and %0.4f lines per cycle from positions %0d and %0d, target %0.4f (SHARE / 256), data bus %0.1f%% and %0.1f%% busy",
             what, Share, rate[0], rate[1], walk_index(first[0]), walk_index(first[1]), real'(Share) / 256.0,
             100.0 * util[0], 100.0 * util[1]);
    blocked_report($sformatf("walk in %s", what));
  endtask

  task walk_case_body();
    int     victim;
    longint rank_lines;
    real    rate[2][2];
    real    util[2];
    real    target;

    for (int p = 0; p < 4; p++) stream.add_row(p, 0, 0, 0, Columns * p, Columns);
    stream.prefill();
    rank_lines = group_lines() / 2;

    victim = int'($urandom % 5);
    kill_channel(victim);
    replace_dimms(victim, 0);
    check_values = 0;
    poll_gap     = 128;
    stream.start();
    env.wait_cycles(500);
    begin_rebuild(victim, Share);
    wait_join();

    wait_walk(256, 20000, "walk in rank 0");
    walk_rate("rank 0", rate[0], util);
    wait_walk(rank_lines + 64, 40000, "walk into rank 1");
    walk_rate("rank 1", rate[1], util);

    target = real'(Share) / 256.0;
    for (int r = 0; r < 2; r++)
      for (int g = 0; g < 2; g++)
        if (rate[r][g] < 0.95 * target || rate[r][g] > 1.05 * target)
          sf_tb_report::error($sformatf("walk in rank %0d, group %0d: %0.4f lines per cycle, more than 5%% from %0.4f",
                                        r, g, rate[r][g], target));

    // A kill of the rebuilt channel stops the walk, and its steps complete once the stream stops
    stop_background();
    env.kill_channel(victim);
    env.ras.rebuild_end();
    stream.halt();
    wait_end(40000, "rank switch walk");
    env.wait_cycles(2 * env.fw.age_cap + 4 * env.fw.alert_window);
    check_end(0, int'(CH_KILLED), 1);
    quiet();
    report_walk("rank switch walk");
  endtask

  task body();
    boot();
    set_backpressure(100, 0);
    stream = new(env);
    if (walk_case) walk_case_body();
    else probe_case();
  endtask
endclass

function automatic sf_test_base sf_test_create_pick(string name);
  test_pick_urgent_hits     urgent_hits;
  test_pick_hit_behind_miss hit_behind_miss;
  test_pick_rank_switch     rank_switch;
  case (name)
    "test_pick_urgent_hits":     begin urgent_hits = new(); return urgent_hits; end
    "test_pick_hit_behind_miss": begin hit_behind_miss = new(); return hit_behind_miss; end
    "test_pick_rank_switch":     begin rank_switch = new(); return rank_switch; end
    default: return null;
  endcase
endfunction
