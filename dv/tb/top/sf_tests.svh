// Top-level tests, selected by +TEST

class test_smoke extends sf_test_base;
  function new();
    super.new("test_smoke");
    watchdog = 40000;
  endfunction

  task body();
    sf_axi_txn   write;
    sf_axi_txn   read;
    bit [39:0]   line;
    line = env.map.random_line();
    env.fw.boot();
    write = env.write_line(0, line, 8'h01, env.random_line_data());
    env.wait_done(write, 5000);
    read = env.read_line(0, line, 8'h02);
    env.wait_done(read, 5000);
    if (read.resp != 0 || read.rline != write.data) sf_tb_report::error("smoke read did not return the line");
  endtask
endclass

class test_ports_each extends sf_test_base;
  function new();
    super.new("test_ports_each");
    watchdog = 60000;
  endfunction

  task body();
    sf_axi_txn write;
    sf_axi_txn read;
    bit [39:0] line;
    env.fw.boot();
    for (int p = 0; p < 4; p++) begin
      line  = env.map.random_line();
      write = env.write_line(p, line, 8'(p), env.random_line_data());
      env.wait_done(write, 5000);
      read = env.read_line(p, line, 8'(p + 4));
      env.wait_done(read, 5000);
      if (read.resp != 0 || read.rline != write.data)
        sf_tb_report::error($sformatf("port %0d did not read back its line", p));
    end
  endtask
endclass

class test_random_all extends sf_test_base;
  function new();
    super.new("test_random_all");
    watchdog = 600000;
  endfunction

  function void configure();
    pop_cfg_t pop;
    pop = env.dcfg.pop();
    env.map.set_layout(pop, 1);
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 16 + int'($urandom % 5);
  endfunction

  task body();
    sf_axi_txn held[$];
    env.fw.boot();

    // Hot lines shared by every port, so reads and writes of one line meet across ports
    make_pool(48);
    prefill();

    // Few IDs with backpressure, then many IDs with gaps, both with bad shapes and ranges
    id_count    = 2;
    illegal_pct = 8;
    range_pct   = 4;
    write_pct   = 45;
    set_backpressure(70, 2);
    traffic(800);
    id_count = 256;
    set_backpressure(50, 4);
    traffic(800);
    env.drain();

    // Push past the outstanding limits with responses stalled
    set_backpressure(100, 0);
    env.agent[0].keep_limits = 0;
    env.agent[0].rready_pct  = 0;
    env.agent[1].keep_limits = 0;
    env.agent[1].bready_pct  = 0;
    for (int i = 0; i < PortReadDepth + 8; i++) held.push_back(env.read_line(0, pool[i % pool.size()], 8'(i)));
    for (int i = 0; i < PortWriteDepth + 8; i++)
      held.push_back(env.write_line(1, pool[i % pool.size()], 8'(i), env.random_line_data()));
    env.wait_cycles(3000);
    sf_tb_report::info($sformatf("with responses stalled: %0d reads and %0d writes accepted",
                                 env.agent[0].reads_open, env.agent[1].writes_open));
    if (env.agent[0].reads_open == 0 || env.agent[1].writes_open == 0)
      sf_tb_report::error("stalled ports accepted nothing");
    env.agent[0].rready_pct = 100;
    env.agent[1].bready_pct = 100;
    env.drain();
  endtask
endclass

class test_reset_mid extends sf_test_base;
  function new();
    super.new("test_reset_mid");
    watchdog = 300000;
  endfunction

  task body();
    sf_axi_txn first_read;
    sf_axi_txn first_write;
    sf_axi_txn check;
    bit [31:0] id;
    bit        slverr;

    bit [39:0] old_pool[$];

    env.fw.boot();
    make_pool(64);
    prefill();
    env.fw.wait_idle();
    old_pool = pool;
    set_backpressure(80, 1);

    // Reset lands in the middle of random traffic over half of the lines
    pool = old_pool[0:31];
    traffic_background(2000);
    env.wait_cycles(1500 + int'($urandom % 500));
    stop_traffic = 1;
    env.reset_assert();
    env.forget_channel_states();
    wait_traffic();
    stop_traffic = 0;
    env.wait_cycles(16);

    // Requests waiting on every port as reset ends; none may be accepted before ENABLE
    set_backpressure(100, 0);
    env.reset_release();
    first_read  = env.read_line(0, env.map.random_line(), 8'h11);
    first_write = env.write_line(1, env.map.random_line(), 8'h22, env.random_line_data());
    env.apb.access(0, 16'(SF_REG_ID), 0, id, slverr);
    if (slverr || id != 32'h5F52_0100)
      sf_tb_report::error($sformatf("APB read of ID in the first cycle after reset: %08h, pslverr %0d", id, slverr));
    env.wait_cycles(50);
    if (first_read.accept_time >= 0 || first_write.accept_time >= 0)
      sf_tb_report::error("a port accepted a request before CTRL.ENABLE");

    env.fw.boot();
    env.wait_done(first_read, 20000);
    env.wait_done(first_write, 20000);
    check = env.read_line(2, first_write.line, 8'h33);
    env.wait_done(check, 20000);
    if (check.resp != 0 || check.rline != first_write.data)
      sf_tb_report::error("line written after reset did not read back");

    // Lines untouched since the groups were idle keep their data, the others hold old or new data
    pool = old_pool;
    write_pct = 0;
    traffic(64);
    write_pct = 40;
    make_pool(64);
    prefill();
    traffic(300);
  endtask
endclass

class test_apb_regs extends sf_test_base;
  function new();
    super.new("test_apb_regs");
    watchdog = 100000;
  endfunction

  local function bit [31:0] legal_value(sf_reg_info info);
    bit [31:0] value;
    value = $urandom & info.mask;
    case (info.offset)
      SF_REG_POP: value = sf_firmware::field($urandom % 2, 0) | sf_firmware::field($urandom % 2, 1) |
                          sf_firmware::field(1 + $urandom % 3, 2) | sf_firmware::field($urandom % 3, 4) |
                          sf_firmware::field(14 + $urandom % 5, 6);
      SF_REG_PHY_LAT: value[4:0] = 5'(3 + $urandom % 20);
      SF_REG_REBUILD_CTRL: value = sf_firmware::field($urandom % 5, 0) | sf_firmware::field($urandom % 65, 8);
      SF_REG_RAS_CTRL: value[SF_REG_RAS_CTRL_PATROL_LSB] = 1'b0;
      default: ;
    endcase
    return value;
  endfunction

  local function bit skip_write(sf_reg_info info);
    return info.offset == SF_REG_CTRL || info.offset == SF_REG_SCHED_SR || info.access != ACC_RW;
  endfunction

  local function bit mapped(sf_reg_info regs[$], int unsigned addr);
    if (addr >= SF_REG_INIT_BASE && addr < SF_REG_INIT_BASE + 8 * SF_REG_INIT_DEPTH) return 1;
    foreach (regs[i]) if (regs[i].offset == addr) return 1;
    return 0;
  endfunction

  task body();
    sf_reg_info regs[$];
    bit [31:0]  data;
    bit [31:0]  value;
    bit         slverr;
    int         unmapped[$];
    int         checked;

    // First cycle out of reset
    env.apb.access(0, 16'(SF_REG_ID), 0, data, slverr);
    if (slverr || data != 32'h5F52_0100) sf_tb_report::error($sformatf("ID in the first cycle reads %08h", data));

    sf_reg_table(regs);
    foreach (regs[i]) begin
      string what;
      what = {"reset value of ", regs[i].name};
      env.fw.check(regs[i].offset, regs[i].reset, '1, what);
      checked++;
    end

    foreach (regs[i]) begin
      string what;
      if (skip_write(regs[i])) continue;
      what  = {"read-back of ", regs[i].name};
      value = legal_value(regs[i]);
      env.fw.write(regs[i].offset, value);
      env.fw.check(regs[i].offset, value, regs[i].mask, what);

      // Power-down and scrub stay off, because the DIMMs have seen no init list
      if (regs[i].offset == SF_REG_SCHED_PD || regs[i].offset == SF_REG_RAS_CTRL)
        env.fw.write(regs[i].offset, regs[i].reset);
    end

    // Writes to read-only registers are ignored without an error
    foreach (regs[i]) begin
      string what;
      if (regs[i].access != ACC_RO) continue;
      what = {"read-only ", regs[i].name, " after a write"};
      env.fw.write(regs[i].offset, $urandom);
      env.fw.check(regs[i].offset, regs[i].reset, '1, what);
    end

    // Byte strobes
    env.fw.write(SF_REG_HOT_ROW, 32'h0000_1234);
    env.apb.access(1, 16'(SF_REG_HOT_ROW), 32'h0000_ABCD, data, slverr, 4'b0001);
    env.fw.check(SF_REG_HOT_ROW, 32'h0000_12CD, '1, "HOT_ROW after a one-byte write");

    // W1C and write-only registers read zero
    env.fw.write(SF_REG_IRQ_STATUS, '1);
    env.fw.check(SF_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after clearing");

    // Init-list RAM entry
    env.fw.write(SF_REG_INIT_BASE + 8 * 5, 32'hCAFE_0123);
    env.fw.write(SF_REG_INIT_BASE + 8 * 5 + 4, 32'h0042_8765);
    env.fw.check(SF_REG_INIT_BASE + 8 * 5, 32'hCAFE_0123, '1, "init entry low word");
    env.fw.check(SF_REG_INIT_BASE + 8 * 5 + 4, 32'h0042_8765, '1, "init entry high word");

    // Unmapped addresses complete with PSLVERR
    unmapped = '{'h000C, 'h0014, 'h0080, 'h00FC, 'h0174, 'h01FC, 'h0274, 'h0314, 'h0414, 'h0504, 'h0610,
                 'h0708, 'h0728, 'h0800, 'h0FFC, 'h1008, 'h1030, 'h1090, 'h11A0, 'h1840, 'h1FFC, 'h2800,
                 'h3000, 'h8000, 'hFFFC};
    foreach (unmapped[i]) begin
      if (mapped(regs, unmapped[i])) continue;
      env.apb.access(0, 16'(unmapped[i]), 0, data, slverr);
      if (!slverr) sf_tb_report::error($sformatf("read of unmapped %04h without PSLVERR", unmapped[i]));
      env.apb.access(1, 16'(unmapped[i]), $urandom, data, slverr);
      if (!slverr) sf_tb_report::error($sformatf("write to unmapped %04h without PSLVERR", unmapped[i]));
    end
    sf_tb_report::info($sformatf("%0d registers checked", checked));
  endtask
endclass

class test_dr1_w_withheld extends sf_test_base;
  function new();
    super.new("test_dr1_w_withheld");
    watchdog = 200000;
  endfunction

  task body();
    dram_addr_t addr;
    bit [39:0]  line_l;
    bit [39:0]  line_m;
    sf_axi_txn  a0;
    sf_axi_txn  a1;
    sf_axi_txn  w;
    sf_axi_txn  old_l;
    sf_axi_txn  load[$];

    env.fw.boot();
    for (int round = 0; round < 24; round++) begin
      addr   = dram_addr_t'($urandom) & dram_addr_t'({2'b0, 3'b111, 2'b11, 18'h0ffff, 7'h7f});
      line_l = env.map.encode(0, addr);
      line_m = env.map.encode(1, addr);
      old_l  = env.write_line(2, line_l, 8'h01, env.random_line_data());
      void'(env.write_line(2, line_m, 8'h02, env.random_line_data()));
      env.wait_done(old_l);
      env.drain();

      // Load on group 1 so a0 waits there
      load.delete();
      for (int i = 0; i < 16; i++) load.push_back(env.read_line(3, line_m ^ 40'(2 * (i + 1)), 8'h40));

      a0 = env.read_line(0, line_m, 8'h07);
      a1 = env.read_line(0, line_l, 8'h07);
      w  = sf_axi_txn::line_txn(1, line_l, 8'h03, env.random_line_data());
      w.w_hold = 1;
      env.agent[0].queue(w);

      // The master sends W only after a1 returns
      fork
        begin
          env.wait_done(a1, 20000);
          w.w_hold = 0;
        end
      join_none
      env.wait_done(w, 20000);
      env.wait_done(a0, 20000);
      if (a1.resp != 0 || a1.rline != old_l.data)
        sf_tb_report::error($sformatf("round %0d: read ahead of the withheld write did not return the old line",
                                      round));
      env.drain();
    end
  endtask
endclass

class test_dr2_same_id extends sf_test_base;
  function new();
    super.new("test_dr2_same_id");
    watchdog = 300000;
  endfunction

  task body();
    bit [39:0] base;
    int        lines;
    real       util[2];

    env.fw.boot();

    // Same ID across both groups; the agent checks R order per ID
    base = env.map.random_line() & ~40'hfff;
    for (int i = 0; i < 64; i++) void'(env.write_line(i % 4, base + 40'(i), 8'(i), env.random_line_data()));
    env.drain();
    set_backpressure(60, 1);
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < 64; i++) void'(env.read_line(p, base + 40'($urandom % 64), 8'h05));
    env.drain();

    // Sequential single-ID streams, one per port, interleaved over one region
    set_backpressure(100, 0);
    lines = 2048;
    base  = env.map.random_line() & ~40'h7ff;
    if (!env.map.in_range(base + 40'(lines))) base = 0;
    for (int i = 0; i < lines; i++) begin
      while (env.agent[i % 4].pending() > 60) env.wait_cycles(1);
      void'(env.write_line(i % 4, base + 40'(i), 8'h09, env.random_line_data()));
    end
    env.drain();
    for (int i = 0; i < lines; i++) void'(env.read_line(i % 4, base + 40'(i), 8'h0a));
    env.wait_cycles(200);
    env.stats_clear();
    env.wait_cycles(600);
    util[0] = env.utilization(0);
    util[1] = env.utilization(1);
    $display("DR-2 sequential single-ID read stream: data-bus utilization group 0 %0.1f%%, group 1 %0.1f%% (target 85%%)",
             100.0 * util[0], 100.0 * util[1]);
    env.drain();
    if (util[0] < 0.85 || util[1] < 0.85) sf_tb_report::error("sequential read stream below 85% data-bus utilization");
  endtask
endclass

class test_dr3_write_stream extends sf_test_base;
  function new();
    super.new("test_dr3_write_stream");
    watchdog = 300000;
  endfunction

  task body();
    bit [39:0] base;
    int        lines;
    int        count_before[2];
    int        span;
    real       intake[2];
    real       util[2];

    env.fw.boot();
    set_backpressure(100, 0);
    lines = 4096;
    base  = env.map.random_line() & ~40'hfff;
    if (!env.map.in_range(base + 40'(lines))) base = 0;
    traffic_running++;
    fork
      begin
        for (int i = 0; i < lines; i++) begin
          while (env.agent[i % 4].pending() > 60) env.wait_cycles(1);
          void'(env.write_line(i % 4, base + 40'(i), 8'(i % 4), env.random_line_data()));
        end
        traffic_running--;
      end
    join_none
    env.wait_cycles(400);
    env.stats_clear();
    for (int g = 0; g < 2; g++) begin
      count_before[g] = 0;
      foreach (env.agent[p]) count_before[g] += env.agent[p].b_count_group[g];
    end
    span = 1000;
    env.wait_cycles(span);
    for (int g = 0; g < 2; g++) begin
      int now_count;
      now_count = 0;
      foreach (env.agent[p]) now_count += env.agent[p].b_count_group[g];
      intake[g] = real'(now_count - count_before[g]) / real'(span);
      util[g]   = env.utilization(g);
    end
    $display("DR-3 four-port write stream: intake %0.2f and %0.2f lines per cycle, data-bus utilization %0.1f%% and %0.1f%% (target 85%%)",
             intake[0], intake[1], 100.0 * util[0], 100.0 * util[1]);
    wait_traffic();
    env.drain();
    if (intake[0] < 0.85 || intake[1] < 0.85 || util[0] < 0.85 || util[1] < 0.85)
      sf_tb_report::error("write stream below 85% data-bus utilization");
  endtask
endclass

class test_boot_init extends sf_test_base;
  function new();
    super.new("test_boot_init");
    watchdog = 100000;
  endfunction

  function void configure();
    pop_cfg_t pop;
    env.dcfg.two_ranks = 1;
    pop = env.dcfg.pop();
    env.map.set_layout(pop, 0);
    foreach (env.fw.mr_data[i]) env.fw.mr_data[i] = 8'($urandom);
    env.fw.mrr_index = $urandom % 3;
    env.fw.pd_idle   = 64;
  endfunction

  task body();
    bit [31:0] status;
    env.fw.read(SF_REG_STATUS, status);
    if (status[SF_REG_STATUS_INIT_DONE_LSB]) sf_tb_report::error("INIT_DONE set before the init list ran");
    env.fw.boot();
    make_pool(64);
    prefill();
    traffic(100);
  endtask
endclass

class test_refresh_load extends sf_test_base;
  function new();
    super.new("test_refresh_load");
    watchdog = 800000;
  endfunction

  task phase(bit same_bank);
    longint start;
    int     refs[2];
    env.dcfg.same_bank = same_bank;
    env.fw.boot();
    make_pool(256);
    prefill();
    start = env.now();
    env.stats_clear();
    while (env.now() - start < 16 * longint'(env.tm.to_regs().refi)) traffic(50);
    env.drain();
    for (int g = 0; g < 2; g++) refs[g] = env.row_ops[g][same_bank ? ROW_REFSB : ROW_REFAB];
    $display("refresh with SAME_BANK %0d: %0d and %0d REF commands in %0d cycles", same_bank, refs[0], refs[1],
             env.now() - start);
    if (refs[0] == 0 || refs[1] == 0) sf_tb_report::error("no refresh under load");
  endtask

  task body();
    depth = 16;
    phase(1);
    env.reset_pulse(8);
    env.forget_channel_states();
    phase(0);
  endtask
endclass

class test_page_policy extends sf_test_base;
  function new();
    super.new("test_page_policy");
    watchdog = 400000;
  endfunction

  task body();
    int ap_count[2];
    int cas_count[2];
    string names[3] = '{"open", "closed", "adaptive"};
    env.fw.boot();
    make_pool(128);
    prefill();
    for (int policy = 0; policy < 3; policy++) begin
      env.fw.wait_idle();
      env.fw.write(SF_REG_SCHED_CTRL, sf_firmware::field(env.fw.age_cap, SF_REG_SCHED_CTRL_AGE_CAP_LSB) |
                                      sf_firmware::field(policy, SF_REG_SCHED_CTRL_PAGE_POLICY_LSB));
      env.ap_clear();
      traffic(200);
      env.drain();
      $display("%s page: %0d of %0d column commands with auto-precharge", names[policy], env.col_ap,
               env.col_cas);
      if (policy == 0 && env.col_ap != 0) sf_tb_report::error("auto-precharge under the open page policy");
      if (policy == 1 && env.col_ap != env.col_cas)
        sf_tb_report::error("column command without auto-precharge under the closed page policy");
    end
  endtask
endclass

class test_power_down extends sf_test_base;
  function new();
    super.new("test_power_down");
    watchdog = 200000;
  endfunction

  task body();
    env.fw.boot();
    make_pool(64);
    prefill();
    env.fw.write(SF_REG_SCHED_PD, 64);
    for (int round = 0; round < 4; round++) begin
      env.stats_clear();
      env.wait_cycles(1500);
      // A group that went idle early may have entered power-down before the window
      for (int g = 0; g < 2; g++) begin
        bit asleep = 1'b0;
        foreach (env.phy[0].dimm[g].power[r])
          if (env.phy[0].dimm[g].power[r] == sf_dimm_model::PowerDown) asleep = 1'b1;
        if (env.row_ops[g][ROW_PDE] == 0 && !asleep)
          sf_tb_report::error($sformatf("round %0d: group %0d not in power-down after 1500 idle cycles",
                                        round, g));
      end
      traffic(40);
      env.drain();
      if (env.row_ops[0][ROW_PDX] == 0 && env.row_ops[1][ROW_PDX] == 0)
        sf_tb_report::error($sformatf("round %0d: traffic without power-down exit", round));
    end
  endtask
endclass

class test_kill_channel extends sf_test_base;
  function new();
    super.new("test_kill_channel");
    watchdog = 400000;
  endfunction

  task body();
    int        chan;
    bit [31:0] state;
    bit [39:0] base;
    int        lines;
    real       latency[2];
    real       util[2];

    env.fw.boot();
    set_backpressure(100, 0);
    lines = 1536;
    base  = env.map.random_line() & ~40'h7ff;
    for (int i = 0; i < lines; i++) begin
      while (env.agent[i % 4].pending() > 60) env.wait_cycles(1);
      void'(env.write_line(i % 4, base + 40'(i), 8'h01, env.random_line_data()));
    end
    env.drain();
    measure_reads(base, lines, latency[0], util[0]);

    make_pool(96);
    prefill();
    chan = $urandom % 5;
    set_backpressure(80, 1);
    traffic_background(600);
    env.wait_cycles(1500);
    sf_tb_report::info($sformatf("killing channel %0d", chan));
    env.kill_channel(chan);
    wait_traffic();
    env.fw.read(SF_REG_CHAN_STATE, state);
    if (state[2 * chan +: 2] != 2'(CH_KILLED)) sf_tb_report::error($sformatf("CHAN_STATE reads %03h", state));
    traffic(150);
    env.drain();

    set_backpressure(100, 0);
    measure_reads(base, lines, latency[1], util[1]);
    $display("channel kill: read latency %0.1f cycles healthy, %0.1f degraded; sequential read utilization %0.1f%% healthy, %0.1f%% degraded",
             latency[0], latency[1], 100.0 * util[0], 100.0 * util[1]);
    if (latency[1] > latency[0] + 2.0) sf_tb_report::error("degraded read latency more than 2 cycles above healthy");
    if (util[1] < 0.98 * util[0]) sf_tb_report::error("degraded throughput more than 2% below healthy");
  endtask
endclass

class test_device_errors extends sf_test_base;
  function new();
    super.new("test_device_errors");
    watchdog = 400000;
  endfunction

  task body();
    int        chan;
    int        dev;
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] dev_before[2];
    bit [31:0] dev_after[2];
    bit [31:0] info;
    bit [31:0] count;
    int        reads;

    env.fw.boot();
    make_pool(48);
    prefill();
    for (int kind = 1; kind <= 5; kind++) begin
      chan = $urandom % 5;
      dev  = $urandom % 10;
      env.fw.read(SF_REG_CHAN_CE0 + 4 * chan, count_before);
      for (int g = 0; g < 2; g++) env.fw.read(SF_REG_DEV_CE_BASE + 4 * (((g * 4) * 5 + chan) * 10 + dev), dev_before[g]);
      env.device_fault(-1, chan, dev, kind, 8'($urandom % 255 + 1));
      sf_tb_report::info($sformatf("device fault kind %0d on channel %0d device %0d", kind, chan, dev));

      write_pct = 0;
      reads = 0;
      foreach (env.agent[p]) reads -= env.agent[p].reads_done;
      traffic(24);
      env.drain();
      foreach (env.agent[p]) reads += env.agent[p].reads_done;

      // Counters and the log over APB
      env.fw.read(SF_REG_CHAN_CE0 + 4 * chan, count_after);
      if (count_after == count_before || count_after - count_before > reads)
        sf_tb_report::error($sformatf("CHAN_CE%0d went from %0d to %0d over %0d reads", chan, count_before, count_after, reads));
      for (int g = 0; g < 2; g++) env.fw.read(SF_REG_DEV_CE_BASE + 4 * (((g * 4) * 5 + chan) * 10 + dev), dev_after[g]);
      if (dev_after[0] == dev_before[0] && dev_after[1] == dev_before[1])
        sf_tb_report::error($sformatf("DEV_CE of channel %0d device %0d did not count", chan, dev));
      env.fw.read(SF_REG_LOG_STATUS, count);
      if (count[5:0] == 0) sf_tb_report::error("error log empty after corrected reads");
      for (int i = 0; i < int'(count[5:0]); i++) begin
        env.fw.read(SF_REG_LOG_INFO, info);
        if (!info[31] || info[10:8] != 3'(ERR_CE) || info[3:1] != 3'(chan) || info[7:4] != 4'(dev))
          sf_tb_report::error($sformatf("log entry %0d: LOG_INFO %08h, expected a CE of channel %0d device %0d",
                                        i, info, chan, dev));
        env.fw.write(SF_REG_LOG_POP, 1);
      end
      env.fw.write(SF_REG_IRQ_STATUS, '1);
      env.clear_faults();
    end
  endtask
endclass

class test_ue_irq extends sf_test_base;
  function new();
    super.new("test_ue_irq");
    watchdog = 200000;
  endfunction

  task body();
    int        chan_a;
    int        chan_b;
    bit [31:0] status;
    bit [31:0] ue_count;
    sf_axi_txn read;

    env.fw.boot();
    make_pool(16);
    prefill();
    chan_a = $urandom % 5;
    chan_b = (chan_a + 1 + $urandom % 4) % 5;
    env.device_fault(-1, chan_a, 1, 1, 8'h5a);
    env.device_fault(-1, chan_a, 6, 1, 8'h3c);
    env.device_fault(-1, chan_b, 2, 1, 8'ha5);
    env.device_fault(-1, chan_b, 9, 1, 8'hc3);

    // Status without the enable
    read = env.read_line(0, pool[0], 8'h01);
    env.wait_done(read);
    if (read.resp != 2'b10) sf_tb_report::error("uncorrectable line did not return SLVERR");
    env.wait_cycles(20);
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_UE_LSB]) sf_tb_report::error("IRQ_STATUS.UE not set");
    if (env.sys.irq) sf_tb_report::error("irq_o asserted with IRQ_ENABLE clear");

    env.fw.write(SF_REG_IRQ_ENABLE, sf_firmware::field(1, SF_REG_IRQ_STATUS_UE_LSB));
    env.wait_cycles(4);
    if (!env.sys.irq) sf_tb_report::error("irq_o not asserted for a pending UE");
    write_pct = 0;
    traffic(8);
    env.drain();
    env.fw.read(SF_REG_LINE_UE, ue_count);
    if (ue_count == 0) sf_tb_report::error("LINE_UE did not count");

    env.clear_faults();
    env.fw.write(SF_REG_IRQ_STATUS, sf_firmware::field(1, SF_REG_IRQ_STATUS_UE_LSB));
    env.wait_cycles(4);
    if (env.sys.irq) sf_tb_report::error("irq_o still asserted after clearing IRQ_STATUS.UE");
  endtask
endclass

class test_dead_channel extends sf_test_base;
  function new();
    super.new("test_dead_channel");
    watchdog = 1500000;
  endfunction

  task body();
    int kinds[5] = '{2, 3, 1, 5, 4};
    string names[6] = '{"alive", "garbage", "zeros", "all ones", "silence", "stale"};
    int chan;
    int other;

    env.fw.boot();
    for (int kill = 0; kill < 2; kill++) begin
      for (int extra = 0; extra < 2; extra++) begin
        foreach (kinds[k]) begin
          chan  = $urandom % 5;
          other = (chan + 1 + $urandom % 4) % 5;
          write_pct = 30;
          make_pool(24);
          prefill();
          env.dead_channel(chan, kinds[k]);
          if (extra) env.device_fault(-1, other, $urandom % 10, 4, 0);
          if (kill) env.kill_channel(chan);
          begin
            string text;
            text = $sformatf("channel %0d dead as %s", chan, names[kinds[k]]);
            if (extra) text = {text, $sformatf(", device failed in channel %0d", other)};
            if (kill) text = {text, ", killed by firmware"};
            sf_tb_report::info(text);
          end
          traffic(30);
          env.drain();
          env.clear_faults();
          if (kill) begin
            // Only a reset or a rebuild brings a killed channel back
            env.reset_pulse(8);
            env.forget_channel_states();
            env.fw.boot();
          end
        end
      end
    end
  endtask
endclass

class test_two_marks_garbage extends sf_test_base;
  function new();
    super.new("test_two_marks_garbage");
    watchdog = 300000;
  endfunction

  task body();
    int chan;
    int dev0;
    int dev1;
    env.fw.boot();
    make_pool(48);
    prefill();
    chan = $urandom % 5;
    dev0 = $urandom % 10;
    dev1 = (dev0 + 1 + $urandom % 9) % 10;
    for (int g = 0; g < 2; g++) env.set_marks(g, 0, chan, 2, dev0, dev1);
    sf_tb_report::info($sformatf("channel %0d marks devices %0d and %0d", chan, dev0, dev1));
    traffic(40);
    env.drain();
    env.dead_channel(chan, 1);
    write_pct = 30;
    traffic(80);
    env.drain();
  endtask
endclass

function automatic sf_test_base sf_test_create(string name);
  test_smoke             smoke;
  test_ports_each        ports_each;
  test_random_all        random_all;
  test_reset_mid         reset_mid;
  test_apb_regs          apb_regs;
  test_dr1_w_withheld    dr1;
  test_dr2_same_id       dr2;
  test_dr3_write_stream  dr3;
  test_boot_init         boot_init;
  test_refresh_load      refresh_load;
  test_page_policy       page_policy;
  test_power_down        power_down;
  test_kill_channel      kill_channel;
  test_device_errors     device_errors;
  test_ue_irq            ue_irq;
  test_dead_channel      dead_channel;
  test_two_marks_garbage two_marks;
  case (name)
    "test_smoke":             begin smoke = new(); return smoke; end
    "test_ports_each":        begin ports_each = new(); return ports_each; end
    "test_random_all":        begin random_all = new(); return random_all; end
    "test_reset_mid":         begin reset_mid = new(); return reset_mid; end
    "test_apb_regs":          begin apb_regs = new(); return apb_regs; end
    "test_dr1_w_withheld":    begin dr1 = new(); return dr1; end
    "test_dr2_same_id":       begin dr2 = new(); return dr2; end
    "test_dr3_write_stream":  begin dr3 = new(); return dr3; end
    "test_boot_init":         begin boot_init = new(); return boot_init; end
    "test_refresh_load":      begin refresh_load = new(); return refresh_load; end
    "test_page_policy":       begin page_policy = new(); return page_policy; end
    "test_power_down":        begin power_down = new(); return power_down; end
    "test_kill_channel":      begin kill_channel = new(); return kill_channel; end
    "test_device_errors":     begin device_errors = new(); return device_errors; end
    "test_ue_irq":            begin ue_irq = new(); return ue_irq; end
    "test_dead_channel":      begin dead_channel = new(); return dead_channel; end
    "test_two_marks_garbage": begin two_marks = new(); return two_marks; end
    default: begin
      sf_test_base extra;
      extra = sf_test_create_alert(name);
      if (extra == null) extra = sf_test_create_ras(name);
      if (extra == null) extra = sf_test_create_rebuild(name);
      if (extra == null) extra = sf_test_create_param(name);
      if (extra == null) extra = sf_test_create_scrub(name);
      if (extra == null) extra = sf_test_create_retire(name);
      if (extra == null) extra = sf_test_create_host(name);
      if (extra == null) extra = sf_test_create_closure(name);
      if (extra == null) extra = sf_test_create_batch(name);
      if (extra == null) extra = sf_test_create_writeback(name);
      if (extra == null) extra = sf_test_create_maint(name);
      if (extra == null) extra = sf_test_create_pick(name);
      if (extra == null) extra = sf_test_create_join(name);
      if (extra == null) extra = sf_test_create_urgent(name);
      if (extra == null) extra = sf_test_create_key(name);
      return extra;
    end
  endcase
endfunction
