// Parameter-range, row-hammer and throughput tests

virtual class sf_param_test_base extends sf_test_base;
  // Deepest queue the feeders keep per port, above the port's outstanding limits
  int        feed_depth = 200;
  int        feeders;

  // Last ACT cycle per group, rank, bank group and bank on the reference channel
  longint    last_act[2][4][8][4];
  int        min_rcd[2];
  bit        watching;

  // CA-parity errors aimed at refresh and RFM commands
  bit        refresh_alerts;
  int        alert_pct = 30;
  int        alert_limit = 40;
  int        alerts_on[16];
  int        alerts_sent;
  longint    block_end[5];

  function new(string name);
    super.new(name);
    foreach (block_end[c]) block_end[c] = -1;
  endfunction

  function void set_population(bit two_dimms, bit two_ranks);
    env.dcfg.two_dimms = two_dimms;
    env.dcfg.two_ranks = two_ranks;
    env.map.set_layout(env.dcfg.pop(), 0);
  endfunction

  // Sequential lines base + first, base + first + step, ... on one port
  task feed(int port, bit write, bit [39:0] base, int count, int first, int step);
    feeders++;
    fork
      begin
        for (int i = first; i < count && !stop_traffic; i += step) begin
          while (env.agent[port].pending() > feed_depth) env.wait_cycles(1);
          if (write) void'(env.write_line(port, base + 40'(i), 8'(port), env.random_line_data()));
          else void'(env.read_line(port, base + 40'(i), 8'(port)));
        end
        feeders--;
      end
    join_none
  endtask

  // Random reads (and write_pct writes) over the pool on every port until stop_traffic
  task feed_pool(int id_spread);
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      feeders++;
      fork
        begin
          while (!stop_traffic) begin
            bit [39:0] line;
            while (env.agent[port].pending() > feed_depth && !stop_traffic) env.wait_cycles(1);
            if (stop_traffic) break;
            line = pool[$urandom % pool.size()];
            if (($urandom % 100) < write_pct)
              void'(env.write_line(port, line, 8'($urandom % id_spread), env.random_line_data()));
            else void'(env.read_line(port, line, 8'($urandom % id_spread)));
          end
          feeders--;
        end
      join_none
    end
  endtask

  task wait_feeders();
    while (feeders != 0) env.wait_cycles(1);
  endtask

  task stop_feeders();
    stop_traffic = 1;
    wait_feeders();
    stop_traffic = 0;
  endtask

  // Data-bus utilization of both groups over span cycles, with the cycle account when named
  task measure(int span, output real util[2], input string what = "");
    env.stats_clear();
    env.wait_cycles(span);
    util[0] = env.utilization(0);
    util[1] = env.utilization(1);
    if (what != "") begin
      env.bus.report(what);
      env.bus.report_batches(what);
    end
  endtask

  function string percent(real value);
    return $sformatf("%0.1f%%", 100.0 * value);
  endfunction

  function int reference_channel();
    for (int c = 0; c < 5; c++) if (env.in_service[c]) return c;
    return 0;
  endfunction

  function void clear_rcd();
    min_rcd = '{1 << 20, 1 << 20};
  endfunction

  // Runs just after the rising edge, when this cycle's commands are on the PHY and the PHY
  // models have not yet taken them, so an error injected here lands on this command
  local function void sample_commands();
    longint   now;
    int       ref_chan;
    phy_row_t row;
    phy_col_t col;
    now      = env.now();
    ref_chan = reference_channel();

    for (int g = 0; g < 2; g++) begin
      row = env.phy_vif[ref_chan].row[g];
      col = env.phy_vif[ref_chan].col[g];
      if (row.op == ROW_ACT) last_act[g][row.rank][row.bg][row.bank] = now;
      if (col.op == COL_RD || col.op == COL_WR) begin
        longint gap;
        gap = now - last_act[g][col.rank][col.bg][col.bank];
        if (last_act[g][col.rank][col.bg][col.bank] >= 0 && gap < longint'(min_rcd[g])) min_rcd[g] = int'(gap);
      end
    end

    // A DIMM that dropped commands in a CA-parity block is held apart from the bank check
    for (int c = 0; c < 5; c++) begin
      if (block_end[c] < 0 || now > block_end[c]) continue;
      for (int g = 0; g < 2; g++) begin
        if (!env.phy[c].dimm[g].diverged) begin
          env.phy[c].dimm[g].diverged       = 1;
          env.phy[c].dimm[g].diverged_cycle = env.phy[c].cycle;
        end
      end
    end

    if (!refresh_alerts || alerts_sent >= alert_limit) return;
    for (int c = 0; c < 5; c++) begin
      if (!env.in_service[c] || (block_end[c] >= 0 && now <= block_end[c] + env.fw.alert_window)) continue;
      for (int g = 0; g < 2; g++) begin
        row = env.phy_vif[c].row[g];
        if (!(row.op inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB, ROW_RFMSB})) continue;
        if (($urandom % 100) >= alert_pct) continue;
        env.phy[c].dimm[g].inject_ca_parity();
        block_end[c] = now + env.dcfg.ca_alert_delay + env.dcfg.ca_alert_pulse;
        alerts_on[int'(row.op)]++;
        alerts_sent++;
        break;
      end
    end
  endfunction

  task start_watch();
    if (watching) return;
    watching = 1;
    foreach (last_act[g, r, b, k]) last_act[g][r][b][k] = -1;
    clear_rcd();
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n) sample_commands();
      end
    join_none
  endtask

  // Largest counts any DIMM in service saw, and the row-hammer violations
  function void hammer_figures(output int max_raa, output int max_row, output int rfms, output int raa_bad,
                               output int hot_bad);
    max_raa = 0;
    max_row = 0;
    rfms    = 0;
    raa_bad = 0;
    hot_bad = 0;
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        sf_dimm_model d;
        d = env.phy[c].dimm[g];
        if (d.max_raa > max_raa) max_raa = d.max_raa;
        if (d.max_row_acts_in_window > max_row) max_row = d.max_row_acts_in_window;
        raa_bad += d.raa_violations;
        hot_bad += d.hot_row_violations;
        if (c == reference_channel()) foreach (d.rfm_count[r]) rfms += d.rfm_count[r];
      end
    end
  endfunction
endclass

// Rows hammered in a few banks of each group, thresholds drawn by seed
class test_row_hammer extends sf_param_test_base;
  int        tier;
  bit        hot_focus;
  bit [39:0] hammer_lines[$];

  // Range seeds (11 and up): one bank per group takes every hammered row, on one rank, for a
  // given number of cycles, and the run must reach the thresholds it names
  bit        range_seed;
  int        span = 40000;
  int        hammer_rank = -1;
  int        hammer_rows = 3;
  bit        one_bank;
  bit        need_imt;
  bit        need_mmt;
  bit        need_hot;
  int        need_windows;
  bit        peaks_after_window;
  int        idle_rank = -1;
  bit        act_alerts;
  bit        random_alerts;
  int        hammered_bg[2];
  int        hammered_bank[2];
  longint    quiet_until[5];
  int        act_alerts_sent;
  int        crc_alerts_sent;
  int        other_alerts_sent;

  function new();
    super.new("test_row_hammer");
    watchdog = 900000;
  endfunction

  function void configure();
    int seed;
    seed = int'(env.seed);
    if (seed > 10) begin
      configure_range(seed);
      return;
    end

    // Odd seeds refresh same-bank, seeds 2 and 3 of every four raise alerts on REF and RFM.
    // Seeds 1 to 4 draw low thresholds, 5 and 6 the full fields, and from 7 on a hot-row
    // threshold below RAA.IMT with one bank hammering a single row.
    env.dcfg.same_bank = seed % 2;
    refresh_alerts     = (seed / 2) % 2;
    tier               = (seed - 1) / 4;
    hot_focus          = seed > 6;
    if (tier == 0 || hot_focus) begin
      env.dcfg.raa_imt      = sf_param_set::log_uniform(hot_focus ? 8 : 4, 48);
      env.dcfg.raa_mmt      = env.dcfg.raa_imt + int'($urandom % (2 * env.dcfg.raa_imt + 1));
      env.dcfg.raa_ref_dec  = sf_param_set::log_uniform(1, env.dcfg.raa_imt);

      // Below RAA.IMT the tracker's forced RFM comes before the RAA one in the single-row bank
      if (hot_focus) env.dcfg.hot_threshold = sf_param_set::log_uniform(4, env.dcfg.raa_imt / 2);
      else env.dcfg.hot_threshold = sf_param_set::log_uniform(4, 64);
      env.dcfg.window_refs  = sf_param_set::log_uniform(1, 64);
    end else begin
      env.dcfg.raa_imt      = sf_param_set::log_uniform(4, 1023);
      env.dcfg.raa_mmt      = env.dcfg.raa_imt + int'($urandom % (1024 - env.dcfg.raa_imt));
      env.dcfg.raa_ref_dec  = sf_param_set::log_uniform(1, env.dcfg.raa_imt);
      env.dcfg.hot_threshold = sf_param_set::log_uniform(4, 65535);
      env.dcfg.window_refs  = sf_param_set::log_uniform(1, 8191);
    end
    env.fw.hot_threshold = env.dcfg.hot_threshold;
    env.fw.page_policy   = 1;
    env.dcfg.window_delay = env.fw.ca_window;
    if (refresh_alerts) begin
      env.dcfg.ca_alert_delay = 1 + int'($urandom % 12);
      env.dcfg.ca_alert_pulse = 2 + int'($urandom % 11);
    end
  endfunction

  // Thresholds at the ends and the middle of their ranges, each with an RAA_DEC and a run length
  // that reach it. RAA_DEC 1 lets the RAA count of the hammered bank climb to IMT, and an
  // RAA_DEC above the ACTs a bank can take between two of its REFs keeps it from ever reaching
  // IMT, so only the tracker forces RFMs.
  function void configure_range(int seed);
    range_seed             = 1;
    one_bank               = 1;
    env.dcfg.same_bank     = 1;
    env.dcfg.raa_ref_dec   = 1;
    env.dcfg.hot_threshold = 65535;
    env.dcfg.window_refs   = 8191;
    case (seed)
      // RAA.IMT and RAA.MMT at the bottom, the middle and the top
      11: begin
        env.dcfg.raa_imt = 1;
        env.dcfg.raa_mmt = 1;
        span             = 12000;
        need_imt         = 1;
        need_mmt         = 1;
      end
      12: begin
        env.dcfg.same_bank = 0;
        env.dcfg.raa_imt   = 512;
        env.dcfg.raa_mmt   = 512;
        span               = 36000;
        need_imt           = 1;
        need_mmt           = 1;
      end
      13: begin
        env.dcfg.raa_imt = 1023;
        env.dcfg.raa_mmt = 1023;
        span             = 36000;
        need_imt         = 1;
        need_mmt         = 1;
      end
      14: begin
        env.dcfg.raa_imt = 1;
        env.dcfg.raa_mmt = 1023;
        span             = 12000;
        need_imt         = 1;
      end
      15: begin
        env.dcfg.raa_imt = 500;
        env.dcfg.raa_mmt = 520;
        span             = 36000;
        need_imt         = 1;
      end

      // Large hot-row thresholds below RAA.MMT, one row in the bank
      16: begin
        env.dcfg.raa_imt       = 1023;
        env.dcfg.raa_mmt       = 1023;
        env.dcfg.hot_threshold = 1000;
        hammer_rows            = 1;
        span                   = 36000;
        need_hot               = 1;
      end
      17: begin
        env.dcfg.same_bank     = 0;
        env.dcfg.raa_imt       = 900;
        env.dcfg.raa_mmt       = 1000;
        env.dcfg.hot_threshold = 700;
        hammer_rows            = 1;
        span                   = 30000;
        need_hot               = 1;
      end

      // Hot-row threshold above RAA.MMT. The REFs take more off the bank's count than it gains
      // between them, so no RFM comes from the RAA count and the tracker binds.
      18: begin
        env.dcfg.raa_imt       = 400;
        env.dcfg.raa_mmt       = 400;
        env.dcfg.raa_ref_dec   = 1023;
        env.dcfg.postpone_max  = 1;
        env.dcfg.hot_threshold = 1200;
        hammer_rows            = 1;
        span                   = 40000;
        need_hot               = 1;
      end

      // Second rank, all-bank refresh with random alerts, alerts on the ACTs of the hammered
      // banks, and a rank in self-refresh or power-down beside the hammered one. Every forced
      // RFM takes IMT off the bank, so with one row below IMT the hot-row threshold binds.
      19: begin
        set_population(0, 1);
        hammer_rank            = 1;
        env.dcfg.raa_imt       = 48;
        env.dcfg.raa_mmt       = 48;
        env.dcfg.raa_ref_dec   = 8;
        env.dcfg.hot_threshold = 20;
        env.dcfg.window_refs   = 64;
        hammer_rows            = 1;
        span                   = 20000;
        need_hot               = 1;
      end
      20: begin
        env.dcfg.same_bank     = 0;
        random_alerts          = 1;
        env.dcfg.raa_imt       = 64;
        env.dcfg.raa_mmt       = 80;
        env.dcfg.raa_ref_dec   = 4;
        env.dcfg.hot_threshold = 24;
        env.dcfg.window_refs   = 16;
        hammer_rows            = 1;
        span                   = 24000;
        need_hot               = 1;
      end
      21: begin
        act_alerts             = 1;
        env.dcfg.raa_imt       = 40;
        env.dcfg.raa_mmt       = 44;
        env.dcfg.raa_ref_dec   = 4;
        env.dcfg.hot_threshold = 16;
        env.dcfg.window_refs   = 32;
        hammer_rows            = 1;
        span                   = 24000;
        need_hot               = 1;
      end
      22: begin
        env.dcfg.same_bank     = 0;
        act_alerts             = 1;
        set_population(0, 1);
        hammer_rank            = 1;
        env.dcfg.raa_imt       = 64;
        env.dcfg.raa_mmt       = 64;
        env.dcfg.raa_ref_dec   = 2;
        env.dcfg.hot_threshold = 40;
        env.dcfg.window_refs   = 16;
        hammer_rows            = 1;
        span                   = 24000;
        need_hot               = 1;
      end
      23: begin
        set_population(0, 1);
        hammer_rank            = 0;
        idle_rank              = 1;
        env.fw.sr_ranks        = 2;
        env.dcfg.raa_imt       = 32;
        env.dcfg.raa_mmt       = 40;
        env.dcfg.raa_ref_dec   = 4;
        env.dcfg.hot_threshold = 24;
        env.dcfg.window_refs   = 32;
        hammer_rows            = 1;
        span                   = 20000;
        need_hot               = 1;
      end
      24: begin
        env.dcfg.same_bank     = 0;
        set_population(0, 1);
        hammer_rank            = 1;
        idle_rank              = 0;
        env.fw.pd_idle         = 64;
        env.dcfg.raa_imt       = 32;
        env.dcfg.raa_mmt       = 32;
        env.dcfg.raa_ref_dec   = 4;
        env.dcfg.hot_threshold = 24;
        env.dcfg.window_refs   = 32;
        hammer_rows            = 1;
        span                   = 20000;
        need_hot               = 1;
      end

      // Long runs. In 31 the top hot-row threshold binds at the reset REFI, and a window of 8191
      // refreshes ends after about 12.8 million cycles. The row takes an ACT about every 22
      // cycles and needs about 1.44 million cycles to reach the threshold again, and the peaks
      // count afresh from the window's end. In 32 REFI 128 makes a window of 8191 refreshes last
      // about a million cycles, and the threshold binds inside each window only if the
      // controller's window is as long as the DIMM model's.
      31: begin
        env.dcfg.raa_imt       = 1023;
        env.dcfg.raa_mmt       = 1023;
        env.dcfg.raa_ref_dec   = 1023;
        env.dcfg.hot_threshold = 65535;
        hammer_rows            = 1;
        span                   = 14600000;
        need_hot               = 1;
        need_windows           = 1;
        peaks_after_window     = 1;
      end
      32: begin
        env.tm.tREFI           = 8 * 128;
        env.dcfg.raa_imt       = 1023;
        env.dcfg.raa_mmt       = 1023;
        env.dcfg.raa_ref_dec   = 1023;
        env.dcfg.hot_threshold = 16000;
        hammer_rows            = 1;
        span                   = 2300000;
        need_hot               = 1;
        need_windows           = 2;
      end
      default: sf_tb_report::fail($sformatf("test_row_hammer has no seed %0d", seed));
    endcase

    // +HAMMER_SPAN shortens a range seed for a speed measurement, and the thresholds it names
    // may then not be reached. +HAMMER_WINDOW and +HAMMER_HOT shrink REF_WINDOW and
    // HOT_ROW.THRESHOLD for a quick run of a long seed's flow.
    void'($value$plusargs("HAMMER_SPAN=%d", span));
    void'($value$plusargs("HAMMER_WINDOW=%d", env.dcfg.window_refs));
    void'($value$plusargs("HAMMER_HOT=%d", env.dcfg.hot_threshold));
    if (span > 100000) watchdog = 64'(span) * 2 + 400000;
    if (need_windows > 1 && watchdog < 64'd8_000_000) watchdog = 64'd8_000_000;
    env.fw.hot_threshold  = env.dcfg.hot_threshold;
    env.fw.page_policy    = 1;
    env.dcfg.window_delay = env.fw.ca_window;
    if (random_alerts || act_alerts) begin
      alert_limit             = span / 400;
      env.dcfg.ca_alert_delay = 1 + int'($urandom % 12);
      env.dcfg.ca_alert_pulse = 2 + int'($urandom % 11);
    end
  endfunction

  // hammer_rows rows of one bank per group on one rank
  function void pick_range_lines();
    dram_addr_t addr;
    for (int g = 0; g < 2; g++) begin
      addr      = '0;
      addr.rank = RankWidth'(hammer_rank >= 0 ? hammer_rank : 0);
      addr.bg   = BgWidth'($urandom % env.dcfg.bank_groups());
      addr.bank = BankWidth'($urandom % env.dcfg.banks());
      hammered_bg[g]   = int'(addr.bg);
      hammered_bank[g] = int'(addr.bank);
      for (int i = 0; i < hammer_rows; i++) begin
        addr.row = RowWidth'($urandom) & env.map.row_mask();
        addr.col = ColWidth'($urandom);
        hammer_lines.push_back(env.map.encode(g[0], addr));
      end
    end
  endfunction

  // CA-parity errors on ACTs to the hammered banks, or CA-parity and write-CRC errors on any
  // command. Runs just after the rising edge, like the base's watcher.
  task start_alerts();
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n && alerts_sent < alert_limit) inject_alerts();
      end
    join_none
  endtask

  local function void inject_alerts();
    longint   now;
    phy_row_t row;
    phy_col_t col;
    now = env.now();
    for (int c = 0; c < 5; c++) begin
      if (!env.in_service[c] || now <= quiet_until[c]) continue;
      if (block_end[c] >= 0 && now <= block_end[c] + env.fw.alert_window) continue;
      for (int g = 0; g < 2; g++) begin
        row = env.phy_vif[c].row[g];
        col = env.phy_vif[c].col[g];
        if (act_alerts && row.op == ROW_ACT && int'(row.rank) == (hammer_rank >= 0 ? hammer_rank : 0) &&
            int'(row.bg) == hammered_bg[g] && int'(row.bank) == hammered_bank[g] && ($urandom % 100) == 0) begin
          env.phy[c].dimm[g].inject_ca_parity();
          block_end[c] = now + env.dcfg.ca_alert_delay + env.dcfg.ca_alert_pulse;
          act_alerts_sent++;
          alerts_sent++;
          return;
        end
        if (!random_alerts || ($urandom % 2000) != 0) continue;
        if (col.op == COL_WR && ($urandom % 2) == 0) begin
          env.phy[c].dimm[g].inject_write_crc();
          quiet_until[c] = now + env.fw.alert_window + env.dcfg.crc_alert_pulse;
          crc_alerts_sent++;
          alerts_sent++;
          return;
        end
        if (row.op != ROW_NOP || col.op != COL_NOP) begin
          env.phy[c].dimm[g].inject_ca_parity();
          block_end[c] = now + env.dcfg.ca_alert_delay + env.dcfg.ca_alert_pulse;
          if (row.op == ROW_ACT) act_alerts_sent++;
          else other_alerts_sent++;
          alerts_sent++;
          return;
        end
      end
    end
  endfunction

  // The row peaks restart at the first refresh window end of the hammered rank, so the run must
  // reach the hot-row threshold again inside the next window
  task restart_peaks();
    fork
      begin
        sf_dimm_model dimm;
        int           rank;
        int           units;
        rank  = hammer_rank >= 0 ? hammer_rank : 0;
        units = env.dcfg.window_refs * (env.dcfg.same_bank ? env.dcfg.banks() : 1);
        dimm  = env.phy[reference_channel()].dimm[0];
        while (dimm.ref_count[rank] < units) env.wait_cycles(256);

        // The DIMM sees the last REF of the window up to CA_WINDOW cycles before it retires
        env.wait_cycles(64);
        for (int c = 0; c < 5; c++)
          for (int g = 0; g < 2; g++) env.phy[c].dimm[g].row_peak.delete();
        $display("row hammer: refresh window of rank %0d ended by cycle %0d, row peaks counted from here", rank,
                 env.now());
      end
    join_none
  endtask

  // Two to four rows in each of four banks per group (one row in the first bank with hot_focus),
  // and twelve rows in a fifth bank so its eight-entry tracker has to replace entries
  function void pick_lines();
    dram_addr_t addr;
    int         rows;
    for (int g = 0; g < 2; g++) begin
      for (int k = 0; k < 5; k++) begin
        addr      = '0;
        addr.rank = RankWidth'($urandom % env.map.ranks());
        addr.bg   = BgWidth'((2 * k + g) % env.dcfg.bank_groups());
        addr.bank = BankWidth'($urandom % env.dcfg.banks());
        rows      = (k == 4) ? 12 : (hot_focus && k == 0) ? 1 : 2 + int'($urandom % 3);
        for (int i = 0; i < rows; i++) begin
          addr.row = RowWidth'($urandom) & env.map.row_mask();
          addr.col = ColWidth'($urandom);
          hammer_lines.push_back(env.map.encode(g[0], addr));
        end
      end
    end
  endfunction

  // Largest count of every hammered row against HOT_ROW.THRESHOLD, from the reference DIMMs
  function void report_rows();
    sf_dimm_model dimm;
    dram_addr_t   addr;
    bit           group;
    int           peak;
    int           bound;
    int           closest;
    bit           seen[bit [32:0]];
    string        rows[2];
    bound   = 0;
    closest = 0;
    rows    = '{"", ""};
    foreach (hammer_lines[i]) begin
      env.map.decode(hammer_lines[i], group, addr);
      addr.col = '0;
      if (seen.exists({group, 32'(addr)})) continue;
      seen[{group, 32'(addr)}] = 1;
      dimm = env.phy[reference_channel()].dimm[group];
      peak = dimm.row_peak_of(int'(addr.rank), int'(addr.bg), int'(addr.bank), int'(addr.row));
      if (peak >= env.dcfg.hot_threshold) bound++;
      if (peak > closest) closest = peak;
      rows[group] = {rows[group], $sformatf(" r%0d bg%0d b%0d row %0h %0d;", addr.rank, addr.bg, addr.bank, addr.row,
                                            peak)};
    end
    $display("row hammer: largest count per hammered row since its last RFM or window start, HOT_ROW.THRESHOLD %0d",
             env.dcfg.hot_threshold);
    $display("  group 0:%s", rows[0]);
    $display("  group 1:%s", rows[1]);
    $display("row hammer: %0d of %0d rows reached HOT_ROW.THRESHOLD %0d, closest row at %0d (%0.1f%%)", bound,
             seen.size(), env.dcfg.hot_threshold, closest, 100.0 * real'(closest) / real'(env.dcfg.hot_threshold));
    if ((hot_focus || need_hot) && bound == 0)
      sf_tb_report::error("no hammered row reached HOT_ROW.THRESHOLD, so the hot-row check never bound");
  endfunction

  // Highest count reached against each threshold, and the thresholds this seed must reach
  function void report_thresholds(int max_raa, int max_row);
    sf_dimm_model dimm;
    int           rank;
    int           windows;
    int           entries;
    int           acts;
    rank    = hammer_rank >= 0 ? hammer_rank : 0;
    dimm    = env.phy[reference_channel()].dimm[0];
    windows = dimm.ref_count[rank] / (env.dcfg.window_refs * (env.dcfg.same_bank ? env.dcfg.banks() : 1));
    $display("row hammer thresholds: RAA.IMT %0d and RAA.MMT %0d against the largest DIMM RAA count %0d, HOT_ROW.THRESHOLD %0d against the largest row count %0d, REF_WINDOW %0d with %0d refreshes (%0d windows) on rank %0d, RAA_DEC %0d",
             env.dcfg.raa_imt, env.dcfg.raa_mmt, max_raa, env.dcfg.hot_threshold, max_row, env.dcfg.window_refs,
             dimm.ref_count[rank], windows, rank, env.dcfg.raa_ref_dec);
    if (need_imt && max_raa < env.dcfg.raa_imt)
      sf_tb_report::error($sformatf("no DIMM RAA count reached RAA.IMT %0d (largest %0d)", env.dcfg.raa_imt, max_raa));
    if (need_mmt && max_raa < env.dcfg.raa_mmt)
      sf_tb_report::error($sformatf("no DIMM RAA count reached RAA.MMT %0d (largest %0d)", env.dcfg.raa_mmt, max_raa));
    if (windows < need_windows)
      sf_tb_report::error($sformatf("%0d refresh windows ended, at least %0d expected", windows, need_windows));
    if (act_alerts || random_alerts) begin
      $display("row hammer alerts: %0d CA-parity errors on ACTs of hammered banks or any ACT, %0d on other commands, %0d write-CRC errors",
               act_alerts_sent, other_alerts_sent, crc_alerts_sent);
      if (act_alerts && act_alerts_sent == 0) sf_tb_report::error("no CA-parity error landed on an ACT of a hammered bank");
      if (random_alerts && alerts_sent == 0) sf_tb_report::error("no random alert was injected");
    end
    if (idle_rank >= 0) begin
      entries   = dimm.row_received[idle_rank][int'(env.fw.sr_ranks != 0 ? ROW_SRE : ROW_PDE)];
      acts    = dimm.row_received[idle_rank][int'(ROW_ACT)];
      $display("row hammer: idle rank %0d got %0d %s and %0d ACTs while rank %0d was hammered", idle_rank, entries,
               env.fw.sr_ranks != 0 ? "SRE" : "PDE", acts, rank);
      if (entries == 0)
        sf_tb_report::error($sformatf("idle rank %0d never entered %s", idle_rank,
                                      env.fw.sr_ranks != 0 ? "self-refresh" : "power-down"));
    end
  endfunction

  task body();
    longint start;
    int     max_raa;
    int     max_row;
    int     rfms;
    int     raa_bad;
    int     hot_bad;

    sf_tb_report::info($sformatf("%s refresh, RAA IMT %0d MMT %0d DEC %0d, HOT_ROW %0d, REF_WINDOW %0d, alerts on REF and RFM %0d",
                                 env.dcfg.same_bank ? "same-bank" : "all-bank", env.dcfg.raa_imt, env.dcfg.raa_mmt,
                                 env.dcfg.raa_ref_dec, env.dcfg.hot_threshold, env.dcfg.window_refs,
                                 refresh_alerts));
    env.fw.boot();
    start_watch();
    if (range_seed) pick_range_lines();
    else pick_lines();
    pool = hammer_lines;
    prefill();
    if (act_alerts || random_alerts) start_alerts();

    // Every read of a closed-page line is one ACT to its row
    write_pct = 10;
    start     = env.now();
    feed_depth = 48;
    feed_pool(16);
    if (peaks_after_window) restart_peaks();
    env.wait_cycles(span);
    stop_feeders();
    env.drain();

    hammer_figures(max_raa, max_row, rfms, raa_bad, hot_bad);
    $display("row hammer: %0d lines in %0d rows over %0d cycles; largest DIMM RAA count %0d (RAA.MMT %0d, IMT %0d), largest row count in a window %0d (HOT_ROW.THRESHOLD %0d); %0d RFM on the reference channel; %0d CA-parity errors on REFab %0d, REFsb %0d, RFMab %0d, RFMsb %0d; RAA violations %0d, hot-row violations %0d",
             hammer_lines.size(), hammer_lines.size(), env.now() - start, max_raa, env.dcfg.raa_mmt,
             env.dcfg.raa_imt, max_row, env.dcfg.hot_threshold, rfms, alerts_sent, alerts_on[int'(ROW_REFAB)],
             alerts_on[int'(ROW_REFSB)], alerts_on[int'(ROW_RFMAB)], alerts_on[int'(ROW_RFMSB)], raa_bad, hot_bad);
    report_rows();
    if (range_seed) report_thresholds(max_raa, max_row);
    if (raa_bad != 0) sf_tb_report::error($sformatf("%0d ACTs took a DIMM RAA count past RAA.MMT", raa_bad));
    if (hot_bad != 0)
      sf_tb_report::error($sformatf("%0d ACTs took a row past HOT_ROW.THRESHOLD within a refresh window", hot_bad));
    if (refresh_alerts && alerts_sent == 0) sf_tb_report::error("no CA-parity error landed on a REF or RFM");
  endtask
endclass

// One random legal parameter set per seed under mixed random traffic
class test_random_params extends sf_param_test_base;
  sf_param_set params;

  function new();
    super.new("test_random_params");
    watchdog = 1500000;
  endfunction

  function void configure();
    params = new();
    params.draw(env, env.seed);
  endfunction

  task body();
    sf_tb_report::info({"parameter set: ", params.sprint(env)});
    env.fw.boot();
    make_pool(96);
    prefill();
    id_count    = 8;
    illegal_pct = 4;
    range_pct   = 4;
    write_pct   = 45;
    set_backpressure(80, 2);
    traffic(250);
    env.drain();

    // A wider pool with many IDs and no backpressure
    make_pool(512);
    prefill();
    id_count = 256;
    set_backpressure(100, 0);
    traffic(250);
    env.drain();
    $display("random parameters: %0d DIMM timing violations with %s", env.counted_violations(),
             params.sprint(env));
  endtask
endclass

// Shadow timing set committed under saturated traffic, and back again
class test_shadow_commit extends sf_param_test_base;
  function new();
    super.new("test_shadow_commit");
    watchdog = 600000;
  endfunction

  function void configure();
    env.fw.page_policy = 1;
  endfunction

  // Every register slower by up to three cycles, RCD by four, REFI shorter
  function timing_cfg_t slower(timing_cfg_t base);
    timing_cfg_t t;
    t          = base;
    t.rcd      = base.rcd + 4;
    t.rp       = base.rp + 8'($urandom % 4);
    t.ras      = base.ras + 8'($urandom % 4);
    t.rc       = t.ras + t.rp + 8'($urandom % 2);
    if (t.rc < base.rc) t.rc = base.rc;
    t.rrd_s    = base.rrd_s + 8'($urandom % 2);
    t.rrd_l    = base.rrd_l + 8'($urandom % 2);
    t.faw      = base.faw + 8'($urandom % 3);
    t.ccd_l_wr = base.ccd_l_wr + 8'($urandom % 3);
    t.wtr_s    = base.wtr_s + 8'($urandom % 3);
    t.wtr_l    = base.wtr_l + 8'($urandom % 3);
    t.wr       = base.wr + 8'($urandom % 4);
    t.rtp      = base.rtp + 8'($urandom % 3);
    t.refsbrd  = base.refsbrd + 8'($urandom % 3);
    t.rfc1     = base.rfc1 + 10'($urandom % 16);
    t.rfcsb    = base.rfcsb + 10'($urandom % 16);
    t.refi     = base.refi - 16'($urandom % 200);
    return t;
  endfunction

  // Commit under traffic; returns the cycles the commit took
  task commit(timing_cfg_t t, output longint cycles);
    longint start;
    start = env.now();
    env.fw.set_timing(t);
    cycles = env.now() - start;
  endtask

  task body();
    timing_cfg_t fast;
    timing_cfg_t slow;
    longint      cycles[2];
    int          seen[3][2];
    real         util[2];

    env.fw.boot();
    start_watch();
    fast = env.tm.to_regs();
    slow = slower(fast);
    make_pool(1024);
    prefill();
    write_pct = 30;
    feed_pool(64);

    env.wait_cycles(1000);
    clear_rcd();
    measure(2000, util);
    seen[0] = min_rcd;

    commit(slow, cycles[0]);
    env.wait_cycles(200);
    clear_rcd();
    measure(2000, util);
    seen[1] = min_rcd;

    commit(fast, cycles[1]);
    env.wait_cycles(200);
    clear_rcd();
    measure(2000, util);
    seen[2] = min_rcd;
    stop_feeders();
    env.drain();

    $display("shadow commit under traffic: commits took %0d and %0d cycles; shortest ACT to column command %0d/%0d cycles with RCD %0d, %0d/%0d with RCD %0d, %0d/%0d after switching back; %0d DIMM violations",
             cycles[0], cycles[1], seen[0][0], seen[0][1], fast.rcd, seen[1][0], seen[1][1], slow.rcd, seen[2][0],
             seen[2][1], env.counted_violations());
    for (int g = 0; g < 2; g++) begin
      if (seen[0][g] >= int'(slow.rcd))
        sf_tb_report::error($sformatf("group %0d never issued a column command closer than the slow RCD before the commit", g));
      if (seen[1][g] < int'(slow.rcd))
        sf_tb_report::error($sformatf("group %0d: ACT to column command %0d cycles after committing RCD %0d", g,
                                      seen[1][g], slow.rcd));
      if (seen[2][g] >= int'(slow.rcd))
        sf_tb_report::error($sformatf("group %0d still spaces ACT and column command by %0d after committing RCD %0d",
                                      g, seen[2][g], fast.rcd));
    end
  endtask
endclass

// Sequential single-ID streams: writes, reads, then reads and writes together
class test_seq_throughput extends sf_param_test_base;
  function new();
    super.new("test_seq_throughput");
    watchdog = 600000;
  endfunction

  // Scheduler and return-slot registers at their reset values
  function void configure();
    env.fw.wm_high     = 48;
    env.fw.wm_low      = 16;
    env.fw.min_batch   = 8;
    env.fw.age_cap     = 512;
    env.fw.page_policy = 2;
    env.fw.slot_floor  = '{16, 16, 16, 16};
    env.fw.slot_cap    = '{80, 80, 80, 80};
  endfunction

  task body();
    bit [39:0] base;
    int        lines;
    real       util[3][2];
    string     names[3] = '{"writes", "reads", "mix"};

    env.fw.boot();
    env.fw.check(SF_REG_SCHED_WM, 32'h0008_1030, '1, "SCHED_WM");
    env.fw.check(SF_REG_SCHED_CTRL, 32'h0002_0200, '1, "SCHED_CTRL");
    env.fw.check(SF_REG_HOST_FLOOR, 32'h1010_1010, '1, "HOST_FLOOR");
    env.fw.check(SF_REG_HOST_CAP, 32'h5050_5050, '1, "HOST_CAP");
    set_backpressure(100, 0);
    lines = 4096;
    base  = 0;

    for (int p = 0; p < 4; p++) feed(p, 1, base, lines, p, 4);
    env.wait_cycles(400);
    measure(1200, util[0], "sequential writes");
    wait_feeders();
    env.drain();

    for (int p = 0; p < 4; p++) feed(p, 0, base, lines, p, 4);
    env.wait_cycles(400);
    measure(1200, util[1], "sequential reads");
    wait_feeders();
    env.drain();

    // Ports 0 and 1 read the first region while 2 and 3 write the next one
    for (int p = 0; p < 2; p++) feed(p, 0, base, lines, p, 2);
    for (int p = 2; p < 4; p++) feed(p, 1, base + 40'(lines), lines, p - 2, 2);
    env.wait_cycles(600);
    measure(2000, util[2], "sequential mix");
    stop_feeders();
    env.drain();

    for (int k = 0; k < 3; k++) begin
      $display("sequential %s: data-bus utilization group 0 %s, group 1 %s (target 85%%)", names[k],
               percent(util[k][0]), percent(util[k][1]));
      if (util[k][0] < 0.85 || util[k][1] < 0.85)
        sf_tb_report::error($sformatf("sequential %s below 85%% data-bus utilization", names[k]));
    end
  endtask
endclass

// Closed-page random lines; the population comes from the seed: 1, 2 or 4 ranks. The window
// covers eight refresh intervals, so where the refreshes fall moves the figure little.
class test_random_closed_page extends sf_param_test_base;
  int ranks;

  function new();
    super.new("test_random_closed_page");
    watchdog = 600000;
  endfunction

  function void configure();
    case ((env.seed - 1) % 3)
      0: set_population(0, 0);
      1: set_population(0, 1);
      default: set_population(1, 1);
    endcase
    ranks = env.map.ranks();
    env.fw.page_policy = 1;
  endfunction

  task body();
    real   util[2];
    real   act_bound;
    real   bound;
    real   mean;
    int    faw;
    int    span;
    string what;

    env.fw.boot();
    set_backpressure(100, 0);
    make_pool(4096);
    prefill();
    write_pct = 0;
    feed_pool(256);
    env.wait_cycles(600);
    span = 8 * int'(env.tm.to_regs().refi);
    what = $sformatf("random closed-page lines, %0d rank(s)", ranks);
    env.rd_acct.clear();
    env.rd_acct.enabled = 1;
    measure(span, util, what);
    env.rd_acct.enabled = 0;
    env.rd_acct.report(what, ranks, 1 << int'(env.dcfg.pop().bg_log2), 1 << int'(env.dcfg.pop().bank_log2));
    stop_feeders();
    env.drain();

    // Four ACTs per tFAW per rank, each ACT one line
    faw       = int'(env.tm.to_regs().faw);
    act_bound = 4.0 * real'(ranks) / real'(faw);
    bound     = (act_bound < 1.0) ? act_bound : 1.0;
    mean      = (util[0] + util[1]) / 2.0;
    $display("random closed-page lines, %0d rank(s), %0d cycles (8 x REFI): %0.3f and %0.3f lines per cycle per group; activate bound %0.2f, line bound 1.00, target 85%% of %0.2f = %0.3f; reached %s of the bound (groups %s and %s)",
             ranks, span, util[0], util[1], act_bound, bound, 0.85 * bound, percent(mean / bound),
             percent(util[0] / bound), percent(util[1] / bound));
    if (mean < 0.85 * bound)
      sf_tb_report::error($sformatf("random closed-page lines at %s of the bound with %0d rank(s)",
                                    percent(mean / bound), ranks));
  endtask
endclass

// All four ports reading and writing at once, against two lines per cycle
class test_full_rate extends sf_param_test_base;
  function new();
    super.new("test_full_rate");
    watchdog = 600000;
  endfunction

  task body();
    bit [39:0] base;
    int        lines;
    int        done_before;
    int        done_after;
    int        span;
    real       util[2];
    real       moved;
    sf_full_rate_mix mix;
    int        bound;
    string     terms;

    env.fw.boot();
    set_backpressure(100, 0);
    lines = 4096;
    base  = 0;
    for (int p = 0; p < 4; p++) feed(p, 1, base, lines, p, 4);
    wait_feeders();
    env.drain();

    for (int p = 0; p < 4; p++) begin
      feed(p, 0, base, lines, p, 4);
      feed(p, 1, base + 40'(lines), lines, p, 4);
    end
    env.wait_cycles(600);
    done_before = 0;
    foreach (env.agent[p]) done_before += env.agent[p].reads_done + env.agent[p].writes_done;
    span = 2000;
    measure(span, util, "full rate");
    done_after = 0;
    foreach (env.agent[p]) done_after += env.agent[p].reads_done + env.agent[p].writes_done;
    stop_feeders();
    env.drain();

    moved = real'(done_after - done_before) / real'(span);
    $display("full rate, four ports reading and writing: data bus %0.3f lines per cycle (group 0 %s, group 1 %s), %0.3f lines per cycle completed at the ports; peak 2.00 (204.8 GB/s), target 85%% = 1.70",
             util[0] + util[1], percent(util[0]), percent(util[1]), moved);
    if (util[0] + util[1] < 1.7)
      sf_tb_report::error($sformatf("full-rate traffic moves %0.3f lines per cycle, below 85%% of the peak",
                                    util[0] + util[1]));

    // The same mix with at most 32 reads outstanding per port, so every read's latency is the
    // group's and none of it is the wait for a return slot
    mix   = new(env);
    bound = mix.read_bound(32, 0, terms);
    mix.start(base, base + 40'(lines), lines, 32);
    env.wait_cycles(600);
    measure(span, util, "full rate, 32 reads per port");
    mix.finish();
    $display("RB-2 full rate, 32 reads per port at most: data bus %0.3f lines per cycle (group 0 %s, group 1 %s), target 1.70",
             util[0] + util[1], percent(util[0]), percent(util[1]));
    if (util[0] + util[1] < 1.7)
      sf_tb_report::error($sformatf("full-rate traffic with 32 reads per port moves %0.3f lines per cycle, below 85%% of the peak",
                                    util[0] + util[1]));
    mix.check_latency(bound, terms, "RB-2 full rate");
  endtask
endclass

// Saturated row-hit traffic at a short REFI; the seed picks POSTPONE_MAX and the refresh mode
class test_refresh_postpone_limit extends sf_param_test_base;
  sf_refresh_watch refresh;

  function new();
    super.new("test_refresh_postpone_limit");
    watchdog = 900000;
  endfunction

  function void configure();
    int limits[4] = '{1, 2, 4, 8};
    env.dcfg.postpone_max = limits[(env.seed - 1) % 4];
    env.dcfg.pullin_max   = 0;
    env.dcfg.same_bank    = env.seed % 2;
    env.tm.tREFI          = 8 * 390;
    env.fw.page_policy    = 0;
  endfunction

  // Reads of one row in every bank group of bank 0, over and over, so every queued request
  // of the rank is a row hit and a refresh always delays one
  task hit_stream(bit [39:0] base, int lines);
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      feeders++;
      fork
        begin
          int index;
          index = port;
          while (!stop_traffic) begin
            while (env.agent[port].pending() > feed_depth && !stop_traffic) env.wait_cycles(1);
            if (stop_traffic) break;
            void'(env.read_line(port, base + 40'(index), 8'(port)));
            index = (index + 4) % lines;
          end
          feeders--;
        end
      join_none
    end
  endtask

  task body();
    bit [39:0] base;
    int        lines;
    int        refi;
    longint    start;
    int        owed;
    int        refs;
    int        span;
    real       util[2];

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

    // Lines 0 to 2047 are row 0 of bank 0 in every bank group of rank 0 with the reset map
    set_backpressure(100, 0);
    lines = 2048;
    base  = 0;
    for (int p = 0; p < 4; p++) feed(p, 1, base, lines, p, 4);
    wait_feeders();
    env.drain();

    start = env.now();
    span  = (env.dcfg.postpone_max + 6) * refi * 2;
    hit_stream(base, lines);
    measure(span, util);
    stop_feeders();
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
    $display("refresh at the postpone limit, %s refresh, REFI %0d, POSTPONE_MAX %0d, row-hit reads at %s and %s of the data bus over %0d cycles: %s; largest DIMM refresh count %0d against POSTPONE_MAX + 1 = %0d, %0d REF commands on the reference channel, %0d DIMM violations",
             env.dcfg.same_bank ? "same-bank" : "all-bank", refi, env.dcfg.postpone_max, percent(util[0]),
             percent(util[1]), env.now() - start, refresh.summary(), owed, env.dcfg.postpone_max + 1, refs,
             env.counted_violations());
    if (owed > env.dcfg.postpone_max + 1)
      sf_tb_report::error($sformatf("a DIMM owed %0d refreshes, above POSTPONE_MAX + 1", owed));
    if (refresh.over_limit != 0)
      sf_tb_report::error($sformatf("%0d refreshes went out with more than POSTPONE_MAX owed", refresh.over_limit));
    if (refresh.at_limit[0] == 0 || refresh.at_limit[1] == 0)
      sf_tb_report::error("saturated row hits never took a group's rank to POSTPONE_MAX, so the limit was not reached");
    if (refs == 0) sf_tb_report::error("no refresh under saturated traffic");
  endtask
endclass

// Two unmarked failed devices in one channel while another channel is dead
class test_beyond_design extends sf_param_test_base;
  function new();
    super.new("test_beyond_design");
    watchdog = 50000000;
  endfunction

  static function string device_kind(int kind);
    case (kind)
      1:       return "pattern";
      2:       return "stuck-at-0";
      3:       return "stuck-at-1";
      4:       return "random";
      default: return "single-lane";
    endcase
  endfunction

  static function string dead_kind_name(int kind);
    case (kind)
      1:       return "garbage";
      2:       return "zeros";
      3:       return "all ones";
      4:       return "silence";
      5:       return "stale data";
      default: return "other lines";
    endcase
  endfunction

  task body();
    int        trials;
    int        batch;
    int        done;
    int        flagged;
    int        wrong;
    int        dead_chan;
    int        dead_kind;
    int        bad_chan;
    int        dev[2];
    int        kind[2];
    bit [7:0]  pattern[2];
    string     setting;
    string     listed[$];
    sf_axi_txn reads[$];
    int        killed;
    string     mode;
    int        fixed_kind;
    bit [2047:0] written[bit [39:0]];

    if (!$value$plusargs("TRIALS=%d", trials)) trials = 20000;

    // Behaviour of the dead channel
    if (!$value$plusargs("DEAD=%s", mode)) mode = "mixed";
    case (mode)
      "mixed", "killed": fixed_kind = 0;
      "garbage":         fixed_kind = 1;
      "zeros":           fixed_kind = 2;
      "ones":            fixed_kind = 3;
      "silence":         fixed_kind = 4;
      "stale":           fixed_kind = 5;
      "other":           fixed_kind = 6;
      default: sf_tb_report::fail($sformatf("unknown +DEAD=%s", mode));
    endcase

    env.fw.boot();
    make_pool(1024);
    foreach (pool[i]) begin
      if (written.exists(pool[i])) continue;
      written[pool[i]] = env.random_line_data();
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      void'(env.write_line(i % 4, pool[i], 8'(i % 16), written[pool[i]]));
    end
    env.drain();
    env.sb.list_misses = 1;
    batch   = 128;
    killed  = -1;
    done    = 0;
    flagged = 0;
    wrong   = 0;

    while (done < trials) begin
      // Dead channel killed by firmware, from the start or for the second half
      if (killed < 0 && (mode == "killed" || (mode == "mixed" && done >= trials / 2))) begin
        killed = int'($urandom % 5);
        env.kill_channel(killed);
      end

      dead_chan = (killed >= 0) ? killed : int'($urandom % 5);
      dead_kind = (fixed_kind != 0) ? fixed_kind : 1 + int'($urandom % 5);
      do bad_chan = int'($urandom % 5); while (bad_chan == dead_chan);
      dev[0] = int'($urandom % 10);
      do dev[1] = int'($urandom % 10); while (dev[1] == dev[0]);
      for (int i = 0; i < 2; i++) begin
        kind[i]    = 1 + int'($urandom % 5);
        pattern[i] = 8'(1 + $urandom % 255);
      end
      env.dead_channel(dead_chan, dead_kind);
      for (int i = 0; i < 2; i++) env.device_fault(-1, bad_chan, dev[i], kind[i], pattern[i]);
      setting = $sformatf("channel %0d dead as %s%s, channel %0d devices %0d (%s %02h) and %0d (%s %02h)",
                          dead_chan, dead_kind_name(dead_kind), (killed >= 0) ? " and killed" : "", bad_chan,
                          dev[0], device_kind(kind[0]), pattern[0], dev[1], device_kind(kind[1]), pattern[1]);

      reads.delete();
      for (int i = 0; i < batch && done + i < trials; i++) begin
        while (env.agent[i % 4].pending() > 100) env.wait_cycles(1);
        reads.push_back(env.read_line(i % 4, pool[$urandom % pool.size()], 8'($urandom % 16)));
      end
      env.drain();
      foreach (reads[i]) begin
        if (reads[i].resp == 2'b10) flagged++;
        else if (reads[i].resp == 2'b00 && reads[i].rline != written[reads[i].line]) wrong++;
        if (reads[i].resp != 2'b10)
          listed.push_back($sformatf("line %0h group %0d: response %0d with %s data; %s", reads[i].line,
                                     reads[i].group, reads[i].resp,
                                     (reads[i].rline == written[reads[i].line]) ? "right" : "wrong", setting));
      end
      done += reads.size();
      env.clear_faults();
    end
    env.sb.list_misses = 0;

    $display("beyond design, dead channel %s: %0d of %0d trials flagged uncorrectable (%0.3f%%, target 99.9%%), %0d not flagged, %0d OKAY with wrong data",
             mode, flagged, done, 100.0 * real'(flagged) / real'(done), done - flagged, wrong);
    foreach (listed[i]) $display("  miss %0d: %s", i, listed[i]);
    if (real'(flagged) < 0.999 * real'(done))
      sf_tb_report::error($sformatf("only %0d of %0d beyond-design trials flagged uncorrectable", flagged, done));
  endtask
endclass

// CTRL.ENABLE cleared with reads and writes in flight, including writes whose W beats come later
class test_enable_clear extends sf_param_test_base;
  bit     checking;
  int     handshakes;

  function new();
    super.new("test_enable_clear");
    watchdog = 600000;
  endfunction

  task watch_ports();
    fork
      forever begin
        @(posedge env.sys.clk);
        if (!checking) continue;
        for (int p = 0; p < 4; p++) begin
          if ((env.axi_vif[p].arvalid && env.axi_vif[p].arready) ||
              (env.axi_vif[p].awvalid && env.axi_vif[p].awready)) begin
            handshakes++;
            sf_tb_report::error($sformatf("port %0d accepted a request in cycle %0d with CTRL.ENABLE clear", p,
                                          env.now()));
          end
        end
      end
    join_none
  endtask

  function int open_transfers();
    int total;
    total = 0;
    foreach (env.agent[p]) total += env.agent[p].reads_open + env.agent[p].writes_open;
    return total;
  endfunction

  task body();
    sf_axi_txn held[4];
    sf_axi_txn late[$];
    int        in_flight;
    int        waited;

    env.fw.boot();
    make_pool(256);
    prefill();
    watch_ports();
    write_pct = 40;

    for (int round = 0; round < 6; round++) begin
      feed_depth = 60;
      feed_pool(32);
      env.wait_cycles(200 + int'($urandom % 400));

      // One write per port whose W beats wait until after the clear
      for (int p = 0; p < 4; p++) begin
        held[p]        = sf_axi_txn::line_txn(1, pool[$urandom % pool.size()], 8'(40 + p), env.random_line_data());
        held[p].w_hold = 1;
        env.agent[p].queue(held[p]);
      end
      waited = 0;
      while (waited < 2000 && (held[0].accept_time < 0 || held[1].accept_time < 0 || held[2].accept_time < 0 ||
                               held[3].accept_time < 0)) begin
        env.wait_cycles(1);
        waited++;
      end
      stop_traffic = 1;

      env.fw.ctrl = 0;
      env.fw.write(SF_REG_CTRL, 0);
      env.wait_cycles(1);
      checking  = 1;
      in_flight = open_transfers();
      foreach (held[p]) held[p].w_hold = 0;

      // Requests that arrive while ENABLE is clear wait at the ports
      late.delete();
      for (int p = 0; p < 4; p++) begin
        late.push_back(env.read_line(p, pool[$urandom % pool.size()], 8'(48 + p)));
        late.push_back(env.write_line(p, pool[$urandom % pool.size()], 8'(52 + p), env.random_line_data()));
      end

      // Everything accepted completes while requests still wait at the ports
      waited = 0;
      while (open_transfers() != 0 && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      foreach (held[p])
        if (held[p].accept_time >= 0 && !held[p].done)
          sf_tb_report::error($sformatf("write with W beats sent after the clear on port %0d never completed", p));
      if (open_transfers() != 0)
        sf_tb_report::error($sformatf("%0d accepted transfers still open %0d cycles after CTRL.ENABLE cleared",
                                      open_transfers(), waited));
      env.wait_cycles(100);
      foreach (late[i])
        if (late[i].accept_time >= 0)
          sf_tb_report::error($sformatf("request on port %0d accepted with CTRL.ENABLE clear", late[i].port));
      $display("round %0d: CTRL.ENABLE cleared with %0d transfers accepted, all done in %0d cycles, %0d requests left waiting at the ports",
               round, in_flight, waited, env.agent[0].pending() + env.agent[1].pending() +
               env.agent[2].pending() + env.agent[3].pending());

      checking = 0;
      env.fw.enable();
      wait_feeders();
      stop_traffic = 0;
      env.drain();
    end
    if (handshakes != 0) sf_tb_report::error($sformatf("%0d requests accepted with CTRL.ENABLE clear", handshakes));
  endtask
endclass

function automatic sf_test_base sf_test_create_param(string name);
  test_row_hammer             row_hammer;
  test_random_params          random_params;
  test_shadow_commit          shadow_commit;
  test_seq_throughput         seq_throughput;
  test_random_closed_page     random_closed_page;
  test_full_rate              full_rate;
  test_refresh_postpone_limit refresh_postpone_limit;
  test_beyond_design          beyond_design;
  test_enable_clear           enable_clear;
  case (name)
    "test_row_hammer":             begin row_hammer = new(); return row_hammer; end
    "test_random_params":          begin random_params = new(); return random_params; end
    "test_shadow_commit":          begin shadow_commit = new(); return shadow_commit; end
    "test_seq_throughput":         begin seq_throughput = new(); return seq_throughput; end
    "test_random_closed_page":     begin random_closed_page = new(); return random_closed_page; end
    "test_full_rate":              begin full_rate = new(); return full_rate; end
    "test_refresh_postpone_limit": begin refresh_postpone_limit = new(); return refresh_postpone_limit; end
    "test_beyond_design":          begin beyond_design = new(); return beyond_design; end
    "test_enable_clear":           begin enable_clear = new(); return enable_clear; end
    default: return null;
  endcase
endfunction
