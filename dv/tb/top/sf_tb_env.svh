// Testbench environment: models, agents, firmware, monitors and the end-of-test checks

class sf_tb_env;
  virtual sf_sys_if sys;
  virtual sf_apb_if apb_vif;
  virtual sf_axi_if axi_vif[4];
  virtual sf_phy_if phy_vif[5];
  virtual sf_obs_if obs_vif;
  virtual sf_walk_obs_if walk_obs_vif;

  int unsigned   seed;
  string         tables;
  int unsigned   replay_depth;

  sf_dram_timing tm;
  sf_dimm_cfg    dcfg;
  sf_phy_model   phy[5];
  sf_bank_check  bank_check;
  sf_ref_code    code;
  sf_ref_map     map;
  sf_ref_ras     ras;
  sf_scoreboard  sb;
  sf_axi_agent   agent[4];
  sf_apb_driver  apb;
  sf_firmware    fw;
  sf_bus_account bus;
  sf_read_account rd_acct;

  bit            enabled;
  bit            in_service[5];
  bit            killed[5];
  bit            rejoin[5];
  longint        last_idle = -1;
  bit            kill_seen;
  longint        watchdog;

  // Per group statistics of channel 0 since the last clear
  longint        stat_start;
  int            bus_busy[2];
  int            row_ops[2][16];
  int            col_cas;
  int            col_ap;

  function new(int unsigned seed, string tables, int unsigned replay_depth);
    this.seed         = seed;
    this.tables       = tables;
    this.replay_depth = replay_depth;
    code = new(tables);
    map  = new();
    ras  = new(code);
    sb   = new(map, code, ras);
    tm   = new();
    dcfg = new();
    foreach (in_service[c]) in_service[c] = 1;
  endfunction

  function void build();
    int vectors;
    vectors = code.self_check(tables);
    sf_tb_report::info($sformatf("reference code matches %0d galois vectors", vectors));
    for (int c = 0; c < 5; c++) phy[c] = new(c, phy_vif[c], dcfg, tm);
    bank_check = new();
    bus = new(this);
    rd_acct = new(this, obs_vif);
    for (int p = 0; p < 4; p++) begin
      agent[p] = new(p, axi_vif[p], sys, sb);
      agent[p].account = bus;
    end
    apb = new(apb_vif);
    fw  = new(apb, this, int'(replay_depth));
  endfunction

  function longint now();
    return sys.cycle;
  endfunction

  task start(longint watchdog);
    this.watchdog = watchdog;
    apb.idle();
    if (map.pop != dcfg.pop()) map.set_layout(dcfg.pop(), 0);
    for (int c = 0; c < 5; c++) begin
      automatic int chan = c;
      fork
        phy[chan].run();
      join_none
    end
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      fork
        agent[port].run();
      join_none
    end
    fork
      monitor();
    join_none
    bus.run();
    rd_acct.run();
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge sys.clk);
  endtask

  // Reset edges sit just after a rising edge, so the first cycle out of reset is a whole one
  task reset_assert();
    @(posedge sys.clk);
    #1;
    sys.rst_n = 0;
    enabled   = 0;
    for (int c = 0; c < 5; c++) phy[c].controller_reset();

    // A channel killed since boot missed writes, so nothing it holds is settled
    sb.reset(kill_seen ? -1 : last_idle);
    bus.flush();
    kill_seen = 0;
    last_idle = -1;
    for (int c = 0; c < 5; c++) begin
      if (!killed[c]) in_service[c] = 1;
    end
  endtask

  function void rejoin_channels();
    foreach (rejoin[c]) begin
      if (!rejoin[c]) continue;
      rejoin[c]     = 0;
      in_service[c] = 1;
      phy[c].set_checking(1);
    end
  endfunction

  task reset_release();
    @(posedge sys.clk);
    #1;
    sys.rst_n = 1;
  endtask

  task reset_pulse(int cycles);
    reset_assert();
    wait_cycles(cycles);
    reset_release();
  endtask

  // Every port must hold its readies low until firmware sets ENABLE, and stay quiet in reset
  local function void port_checks();
    for (int p = 0; p < 4; p++) begin
      if (!enabled && sys.rst_n && (axi_vif[p].awready || axi_vif[p].wready || axi_vif[p].arready))
        sf_tb_report::error($sformatf("port %0d ready before CTRL.ENABLE", p));
    end
  endfunction

  task monitor();
    longint start;
    start = now();
    forever begin
      @(posedge sys.clk);
      if (now() - start > watchdog)
        sf_tb_report::fail($sformatf("watchdog: %0d cycles", watchdog));
      port_checks();
      bank_check.check(phy, in_service);
      collect_stats();
    end
  endtask

  // Statistics come from the first channel that still gets commands
  local function void collect_stats();
    phy_row_t row;
    phy_col_t col;
    int       c;
    c = 0;
    while (c < 4 && killed[c]) c++;
    for (int g = 0; g < 2; g++) begin
      // Read and write data can be on the PHY in the same cycle, because rd_lat and wrdata_lat
      // differ, while the DRAM data bus moves them in different cycles, so each burst counts
      bus_busy[g] += int'(phy_vif[c].rddata_valid[g]) + int'(phy_vif[c].wrdata_en[g]);
      row = phy_vif[c].row[g];
      col = phy_vif[c].col[g];
      row_ops[g][int'(row.op)]++;
      if (col.op == COL_RD || col.op == COL_WR) begin
        col_cas++;
        if (col.ap) col_ap++;
      end
    end
  endfunction

  function void stats_clear();
    stat_start = now();
    bus.clear();
    foreach (bus_busy[g]) begin
      bus_busy[g] = 0;
      foreach (row_ops[g, i]) row_ops[g][i] = 0;
    end
  endfunction

  function void ap_clear();
    col_cas = 0;
    col_ap  = 0;
  endfunction

  function real utilization(int group);
    longint span;
    span = now() - stat_start;
    return (span > 0) ? real'(bus_busy[group]) / real'(span) : 0.0;
  endfunction

  // Faults in the DIMM models and the reference model together
  function void device_fault(int group, int chan, int dev, int kind, bit [7:0] pattern);
    for (int g = 0; g < 2; g++) begin
      if (group >= 0 && g != group) continue;
      phy[chan].dimm[g].set_device_fault(dev, kind, pattern);
      ras.dev_kind[g][chan][dev]    = kind;
      ras.dev_pattern[g][chan][dev] = pattern;
    end
  endfunction

  function void dead_channel(int chan, int kind);
    for (int g = 0; g < 2; g++) begin
      phy[chan].dimm[g].set_dead(kind);
      ras.dead_kind[g][chan] = kind;
    end
  endfunction

  function void clear_faults();
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) phy[c].dimm[g].clear_faults();
    end
    foreach (ras.dev_kind[g, c, d]) ras.dev_kind[g][c][d] = 0;
    foreach (ras.dead_kind[g, c]) ras.dead_kind[g][c] = 0;
  endfunction

  // The killed channel leaves the bank check and the timing check from the kill on
  task kill_channel(int chan);
    killed[chan]            = 1;
    kill_seen               = 1;
    in_service[chan]        = 0;
    ras.killed[chan]        = 1;
    phy[chan].set_checking(0);
    fw.set_channel_state(chan, int'(CH_KILLED));
  endtask

  task set_marks(int group, int rank, int chan, int count, int dev0, int dev1);
    ras.mark_count[group][rank][chan] = 0;
    if (count > 0) ras.set_mark(group, rank, chan, dev0);
    if (count > 1) ras.set_mark(group, rank, chan, dev1);
    fw.set_marks(group, rank, chan, count, dev0, dev1);
  endtask

  // After a reset every register is back at its reset value. A channel that was killed keeps
  // the bank state it froze with until the init list closes every bank, so it rejoins the checks
  // only after the init list.
  function void forget_channel_states();
    foreach (killed[c]) begin
      rejoin[c] = killed[c];
      killed[c] = 0;
    end
    foreach (ras.killed[c]) ras.killed[c] = 0;
    foreach (ras.mark_count[g, r, c]) ras.mark_count[g][r][c] = 0;
  endfunction

  // Traffic helpers
  function bit [2047:0] random_line_data();
    bit [2047:0] data;
    for (int i = 0; i < 64; i++) data[32 * i +: 32] = $urandom;
    return data;
  endfunction

  function sf_axi_txn write_line(int port, bit [39:0] line, bit [7:0] id, bit [2047:0] data);
    sf_axi_txn t;
    t = sf_axi_txn::line_txn(1, line, id, data);
    agent[port].queue(t);
    return t;
  endfunction

  function sf_axi_txn read_line(int port, bit [39:0] line, bit [7:0] id);
    sf_axi_txn t;
    t = sf_axi_txn::line_txn(0, line, id);
    agent[port].queue(t);
    return t;
  endfunction

  task wait_done(sf_axi_txn t, int limit = 100000);
    int waited;
    waited = 0;
    while (!t.done) begin
      @(posedge sys.clk);
      if (++waited > limit) sf_tb_report::fail($sformatf("no response after %0d cycles: %s", limit, t.sprint()));
    end
  endtask

  function bit agents_idle();
    foreach (agent[p]) if (!agent[p].idle()) return 0;
    return 1;
  endfunction

  task drain(int limit = 200000);
    int waited;
    waited = 0;
    while (!agents_idle()) begin
      @(posedge sys.clk);
      if (++waited > limit) begin
        foreach (agent[p])
          sf_tb_report::info($sformatf("port %0d: %0d reads and %0d writes open, %0d queued", p,
                                       agent[p].reads_open, agent[p].writes_open, agent[p].pending()));
        sf_tb_report::fail($sformatf("traffic did not drain in %0d cycles", limit));
      end
    end
  endtask

  // Stored bursts of every settled line equal the reference encoding on the channels in service
  function int check_stored();
    sf_axi_txn   values[$];
    bit [639:0]  expected[5];
    bit [639:0]  seen[5];
    bit [639:0]  parity;
    bit          match;
    int          lines;
    bit [31:0]   key;
    foreach (sb.lines[l]) begin
      if (!sb.settled(l)) continue;
      sb.final_values(l, values);
      if (values.size() == 0) continue;
      lines++;
      match = 0;
      key   = values[0].dram;
      for (int c = 0; c < 5; c++) seen[c] = phy[c].dimm[values[0].group].peek(key);
      foreach (values[i]) begin
        bit all;
        code.stripe_bursts(values[i].data, values[i].group, values[i].dram, expected);
        all = 1;
        for (int c = 0; c < 5; c++) if (!killed[c] && seen[c] != expected[c]) all = 0;
        if (all) match = 1;
      end
      if (!match) begin
        string diff;
        code.stripe_bursts(values[values.size() - 1].data, values[0].group, values[0].dram, expected);
        diff = "";
        for (int c = 0; c < 5; c++) if (!killed[c] && seen[c] != expected[c]) diff = {diff, $sformatf(" %0d", c)};
        sf_tb_report::error($sformatf("stored bursts of line %0h (group %0d, %0h) differ on channels%s", l,
                                      values[0].group, key, diff));
      end

      // Parity relation on the stored bursts
      if (!killed[0] && !killed[1] && !killed[2] && !killed[3] && !killed[4]) begin
        parity = seen[0] ^ seen[1] ^ seen[2] ^ seen[3];
        if (parity != seen[4])
          sf_tb_report::error($sformatf("stored parity burst of line %0h is not the XOR of the data bursts", l));
      end
    end
    return lines;
  endfunction

  // Killed channels stop counting in the DIMM model itself
  function int counted_violations();
    int total;
    total = 0;
    for (int c = 0; c < 5; c++) total += phy[c].violations();
    return total;
  endfunction

  // End of every test: drained traffic, idle groups, stored bursts, DIMM timing, empty scoreboard
  task final_checks();
    int lines;
    int violations;
    drain();
    if (sys.rst_n && enabled) fw.wait_idle();
    wait_cycles(64);

    lines = check_stored();
    for (int c = 0; c < 5; c++)
      if (!killed[c]) for (int g = 0; g < 2; g++) phy[c].dimm[g].final_check(phy[c].cycle);
    violations = counted_violations();
    if (violations != 0) sf_tb_report::error($sformatf("%0d DIMM timing violations", violations));
    if (bank_check.mismatches != 0)
      sf_tb_report::error($sformatf("%0d bank state mismatches between channels", bank_check.mismatches));
    if (!sb.empty())
      sf_tb_report::error($sformatf("scoreboard not empty: %0d reads and %0d writes outstanding",
                                    sb.outstanding_reads, sb.outstanding_writes));
    if (ras.model_wrong != 0)
      sf_tb_report::info($sformatf("note: %0d reference decodes returned wrong data (beyond the code)",
                                   ras.model_wrong));
    sf_tb_report::info($sformatf("%s; %0d stored lines checked", sb.summary(), lines));
  endtask
endclass
