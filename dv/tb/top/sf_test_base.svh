// Common flow and traffic helpers of the top-level tests

virtual class sf_test_base;
  string     name;
  sf_tb_env  env;
  longint    watchdog = 400000;
  bit [39:0] pool[$];

  // Traffic mix of traffic()
  int        write_pct   = 40;
  int        id_count    = 4;
  int        illegal_pct = 0;
  int        range_pct   = 0;
  int        depth       = 24;

  // Background traffic
  bit        stop_traffic;
  int        traffic_running;

  function new(string name);
    this.name = name;
  endfunction

  // Called after the environment is built and before anything runs
  virtual function void configure();
  endfunction

  pure virtual task body();

  task run();
    longint limit;
    sf_tb_report::test_name = name;
    void'($urandom(env.seed));
    env.build();
    configure();
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog = limit;
    env.start(watchdog);
    env.wait_cycles(8);
    env.reset_release();
    body();
    env.final_checks();
    if (sf_tb_report::errors != 0)
      sf_tb_report::fail($sformatf("%0d errors, first at %s", sf_tb_report::errors, sf_tb_report::first_error));
    $display("TEST PASSED: %s", name);
    $finish;
  endtask

  function bit [7:0] random_id();
    return (id_count >= 256) ? 8'($urandom) : 8'($urandom % id_count);
  endfunction

  function void make_pool(int count);
    pool.delete();
    for (int i = 0; i < count; i++) pool.push_back(env.map.random_line());
  endfunction

  // Writes every pool line once so later reads have data
  task prefill();
    foreach (pool[i]) begin
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      void'(env.write_line(i % 4, pool[i], random_id(), env.random_line_data()));
    end
    env.drain();
  endtask

  local function sf_axi_txn next_txn();
    int        roll;
    bit        write;
    bit [39:0] line;
    write = ($urandom % 100) < write_pct;
    line  = pool[$urandom % pool.size()];
    roll  = $urandom % 100;
    if (roll < illegal_pct) return sf_axi_txn::illegal_txn(write, $urandom % 7, line, random_id());
    if (roll < illegal_pct + range_pct) line = env.map.random_out_of_range();
    return sf_axi_txn::line_txn(write, line, random_id(), write ? env.random_line_data() : '0);
  endfunction

  // Random traffic on the given ports over the pool
  task traffic(int per_port, bit [3:0] ports = 4'hf);
    fork
      begin
        for (int p = 0; p < 4; p++) begin
          automatic int port = p;
          if (!ports[port]) continue;
          fork
            begin
              for (int i = 0; i < per_port && !stop_traffic; i++) begin
                while (env.agent[port].pending() > depth) env.wait_cycles(1);
                env.agent[port].queue(next_txn());
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  task traffic_background(int per_port, bit [3:0] ports = 4'hf);
    traffic_running++;
    fork
      begin
        traffic(per_port, ports);
        traffic_running--;
      end
    join_none
  endtask

  task wait_traffic();
    while (traffic_running != 0) env.wait_cycles(1);
  endtask

  // Returns once a refresh of the rank has been seen and none has followed for tRFC1 + 32
  // cycles. Refreshes, pulled-in ones too, come in bursts at most every REFI / 4 cycles, so a
  // read sent then meets none.
  task after_refresh(int group, int rank);
    longint seen;
    longint start;
    longint quiet;
    quiet = longint'(env.tm.to_regs().rfc1) + 32;
    start = env.now();
    seen  = env.bus.refresh_start[group][rank];
    while (env.bus.refresh_start[group][rank] == seen && env.now() - start < 20000) env.wait_cycles(1);
    while (env.now() - env.bus.refresh_start[group][rank] < quiet && env.now() - start < 20000) env.wait_cycles(1);
  endtask

  // Unloaded read latency (AR handshake to first R beat) and the data-bus utilization of a
  // sequential read stream over lines base to base + count - 1, which must hold data. Each of
  // the 16 reads goes out at the same point after a refresh of its rank, with the groups in read
  // mode, so that the healthy and the degraded run see the same state.
  task measure_reads(bit [39:0] base, int count, output real latency, output real utilization);
    sf_axi_txn  read;
    longint     total;
    bit [39:0]  line;
    bit         group;
    dram_addr_t addr;
    total = 0;

    // One read of each group first, not counted, so that neither group is still in write mode
    for (int g = 0; g < 2; g++) begin
      read = env.read_line(0, base + 40'(count - 1 - g), 8'h31);
      env.wait_done(read);
    end

    for (int i = 0; i < 16; i++) begin
      line = base + 40'(i * 37 % count);
      env.map.decode(line, group, addr);
      after_refresh(int'(group), int'(addr.rank));
      read = env.read_line(i % 4, line, 8'h31);
      env.wait_done(read);
      total += read.first_r_time - read.accept_time;
      sf_tb_report::info($sformatf("read %0d of line %0h (group %0d bg %0d bank %0d): %0d cycles, last refresh of its rank %0d cycles before its AR",
                                   i, read.line, read.group, read.dram.bg, read.dram.bank,
                                   read.first_r_time - read.accept_time,
                                   read.accept_time - env.bus.refresh_start[read.group][read.dram.rank]));
    end
    latency = real'(total) / 16.0;
    for (int i = 0; i < count; i++) void'(env.read_line(i % 4, base + 40'(i), 8'h32));
    env.wait_cycles(200);
    env.stats_clear();
    env.wait_cycles(count / 4);
    utilization = (env.utilization(0) + env.utilization(1)) / 2.0;
    env.drain();
  endtask

  task set_backpressure(int ready_pct, int gap_max);
    foreach (env.agent[p]) begin
      env.agent[p].bready_pct = ready_pct;
      env.agent[p].rready_pct = ready_pct;
      env.agent[p].gap_max    = gap_max;
    end
  endtask
endclass
