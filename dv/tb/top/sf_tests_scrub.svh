// Patrol and demand scrub at the top level

typedef struct {
  int chan_ce[5];
  int chan_ue[5];
  int line_ce;
  int line_ue;
  int mismatch;
  int patrol_steps;
  int patrol_mismatch;
  int demand_queued;
  int demand_dropped;
  int scrub_writes;
  int overflow;
} sf_scrub_counts_t;

virtual class sf_scrub_test_base extends sf_ras_test_base;
  // Lines of each group in patrol order from the first line, the ones the tests write
  bit [39:0]        region[2][$];
  dram_addr_t       region_addr[2][$];
  longint           reset_cycle;

  // Stored bursts of the region before a scrub, by {group, address}
  bit [4:0][639:0]  stored_before[bit [32:0]];

  // Patrol reads of each group in order since the last clear, on the first channel in service
  bit [31:0]        visits[2][$];

  sf_scrub_counts_t counts_before;
  int               dev_ce_before[2][5][10];

  function new(string name);
    super.new(name);
  endfunction

  // Deterministic device faults, so one decode of the model is the outcome
  function int fixed_kind();
    int kinds[4] = '{1, 2, 3, 5};
    return kinds[$urandom % 4];
  endfunction

  // Line n of a group in patrol order: bank group lowest, then bank, column, row and rank
  function dram_addr_t patrol_addr(int index);
    dram_addr_t addr;
    int         bgs;
    int         banks;
    int         rows;
    bgs   = 1 << int'(env.map.pop.bg_log2);
    banks = 1 << int'(env.map.pop.bank_log2);
    rows  = 1 << int'(env.map.pop.row_bits);
    addr      = '0;
    addr.bg   = BgWidth'(index % bgs);
    index    /= bgs;
    addr.bank = BankWidth'(index % banks);
    index    /= banks;
    addr.col  = ColWidth'(index % 128);
    index    /= 128;
    addr.row  = RowWidth'(index % rows);
    addr.rank = RankWidth'(index / rows);
    return addr;
  endfunction

  // The first per_group lines of both groups in patrol order become the pool
  function void make_region(int per_group);
    bit [39:0] line;
    pool.delete();
    for (int g = 0; g < 2; g++) begin
      region[g].delete();
      region_addr[g].delete();
    end
    for (int i = 0; i < per_group; i++) begin
      for (int g = 0; g < 2; g++) begin
        line = env.map.encode(g[0], patrol_addr(i));
        region[g].push_back(line);
        region_addr[g].push_back(patrol_addr(i));
        pool.push_back(line);
      end
    end
  endfunction

  function void stored(int group, dram_addr_t addr, output bit [639:0] bursts[5]);
    for (int c = 0; c < 5; c++) bursts[c] = env.phy[c].dimm[group].peek(addr);
  endfunction

  function void snapshot();
    bit [639:0] bursts[5];
    stored_before.delete();
    for (int g = 0; g < 2; g++) begin
      foreach (region_addr[g][i]) begin
        stored(g, region_addr[g][i], bursts);
        for (int c = 0; c < 5; c++) stored_before[{g[0], region_addr[g][i]}][c] = bursts[c];
      end
    end
  endfunction

  // Stored cells of one device flipped on every channel-c burst of the given lines
  function void corrupt(int group, dram_addr_t addr, int chan, int dev, bit [7:0] pattern);
    env.phy[chan].dimm[group].corrupt_device(addr, dev, pattern);
  endfunction

  function void track(bit on);
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        env.phy[c].dimm[g].track_accesses = on;
        env.phy[c].dimm[g].clear_accesses();
      end
    end
  endfunction

  function int reads_of(int group, dram_addr_t addr);
    return env.phy[reference_channel(-1)].dimm[group].reads_at(addr);
  endfunction

  // Writes a line received on every channel in service
  function int writes_of(int group, dram_addr_t addr, output bit uneven);
    int count;
    int first;
    first  = -1;
    uneven = 0;
    for (int c = 0; c < 5; c++) begin
      if (!env.in_service[c]) continue;
      count = env.phy[c].dimm[group].writes_at(addr);
      if (first < 0) first = count;
      else if (count != first) uneven = 1;
    end
    return first;
  endfunction

  // Reads of each group in order, with each address once
  function void collect_visits();
    int           chan;
    bit           seen[bit [31:0]];
    chan = reference_channel(-1);
    for (int g = 0; g < 2; g++) begin
      visits[g].delete();
      seen.delete();
      foreach (env.phy[chan].dimm[g].rd_order[i]) begin
        bit [31:0] addr;
        addr = env.phy[chan].dimm[g].rd_order[i];
        if (seen.exists(addr)) continue;
        seen[addr] = 1;
        visits[g].push_back(addr);
      end
    end
  endfunction

  task read_counts(output sf_scrub_counts_t counts);
    bit [31:0] value;
    for (int c = 0; c < 5; c++) begin
      read_counter(SF_REG_CHAN_CE0 + 4 * c, counts.chan_ce[c]);
      read_counter(SF_REG_CHAN_UE0 + 4 * c, counts.chan_ue[c]);
    end
    read_counter(SF_REG_LINE_CE, counts.line_ce);
    read_counter(SF_REG_LINE_UE, counts.line_ue);
    read_counter(SF_REG_MISMATCH, counts.mismatch);
    read_counter(SF_REG_PATROL_STEPS, counts.patrol_steps);
    read_counter(SF_REG_PATROL_MISMATCH, counts.patrol_mismatch);
    read_counter(SF_REG_DEMAND_QUEUED, counts.demand_queued);
    read_counter(SF_REG_DEMAND_DROPPED, counts.demand_dropped);
    read_counter(SF_REG_SCRUB_WRITES, counts.scrub_writes);
    env.fw.read(SF_REG_LOG_STATUS, value);
    counts.overflow = int'(value[31:16]);
  endtask

  task read_dev_ce_all(int rank, output int counts[2][5][10]);
    bit [31:0] value;
    for (int g = 0; g < 2; g++)
      for (int c = 0; c < 5; c++)
        for (int d = 0; d < 10; d++) begin
          env.fw.read(SF_REG_DEV_CE_BASE + 4 * (((g * 4 + rank) * 5 + c) * 10 + d), value);
          counts[g][c][d] = int'(value[15:0]);
        end
  endtask

  // Start of a measured phase: model counts cleared, log emptied, register counts noted
  task begin_phase();
    clear_log_and_irq();
    env.ras.clear_counts();
    read_counts(counts_before);
    read_dev_ce_all(0, dev_ce_before);
  endtask

  function void expect_count(string what, int seen, int expected);
    if (seen != expected) sf_tb_report::error($sformatf("%s is %0d, expected %0d", what, seen, expected));
  endfunction

  // Register counts against the model since begin_phase()
  task check_counts(string phase, int scrub_writes, int patrol_steps, int demand_queued, int demand_dropped,
                    output sf_scrub_counts_t now);
    int dev_ce[2][5][10];
    read_counts(now);
    for (int c = 0; c < 5; c++) begin
      expect_count($sformatf("%s: CHAN_CE%0d increase", phase, c), now.chan_ce[c] - counts_before.chan_ce[c],
                   env.ras.chan_ce[c]);
      expect_count($sformatf("%s: CHAN_UE%0d increase", phase, c), now.chan_ue[c] - counts_before.chan_ue[c],
                   env.ras.chan_ue[c]);
    end
    expect_count({phase, ": LINE_CE increase"}, now.line_ce - counts_before.line_ce, env.ras.line_ce);
    expect_count({phase, ": LINE_UE increase"}, now.line_ue - counts_before.line_ue, env.ras.line_ue);
    expect_count({phase, ": MISMATCH increase"}, now.mismatch - counts_before.mismatch, env.ras.unblamed_lines);
    if (scrub_writes >= 0)
      expect_count({phase, ": SCRUB_WRITES increase"}, now.scrub_writes - counts_before.scrub_writes, scrub_writes);
    if (patrol_steps >= 0)
      expect_count({phase, ": PATROL_STEPS increase"}, now.patrol_steps - counts_before.patrol_steps, patrol_steps);
    if (demand_queued >= 0)
      expect_count({phase, ": DEMAND_QUEUED increase"}, now.demand_queued - counts_before.demand_queued,
                   demand_queued);
    if (demand_dropped >= 0)
      expect_count({phase, ": DEMAND_DROPPED increase"}, now.demand_dropped - counts_before.demand_dropped,
                   demand_dropped);
    read_dev_ce_all(0, dev_ce);
    foreach (dev_ce[g, c, d])
      expect_count($sformatf("%s: DEV_CE group %0d rank 0 channel %0d device %0d increase", phase, g, c, d),
                   dev_ce[g][c][d] - dev_ce_before[g][c][d], env.ras.dev_ce[g][0][c][d]);
    $display("%s: CHAN_CE +%0d/%0d/%0d/%0d/%0d, CHAN_UE +%0d/%0d/%0d/%0d/%0d, LINE_CE +%0d, LINE_UE +%0d, MISMATCH +%0d",
             phase, now.chan_ce[0] - counts_before.chan_ce[0], now.chan_ce[1] - counts_before.chan_ce[1],
             now.chan_ce[2] - counts_before.chan_ce[2], now.chan_ce[3] - counts_before.chan_ce[3],
             now.chan_ce[4] - counts_before.chan_ce[4], now.chan_ue[0] - counts_before.chan_ue[0],
             now.chan_ue[1] - counts_before.chan_ue[1], now.chan_ue[2] - counts_before.chan_ue[2],
             now.chan_ue[3] - counts_before.chan_ue[3], now.chan_ue[4] - counts_before.chan_ue[4],
             now.line_ce - counts_before.line_ce, now.line_ue - counts_before.line_ue,
             now.mismatch - counts_before.mismatch);
    $display("%s: PATROL_STEPS +%0d, PATROL_MISMATCH %0d, DEMAND_QUEUED +%0d, DEMAND_DROPPED +%0d, SCRUB_WRITES +%0d",
             phase, now.patrol_steps - counts_before.patrol_steps, now.patrol_mismatch,
             now.demand_queued - counts_before.demand_queued, now.demand_dropped - counts_before.demand_dropped,
             now.scrub_writes - counts_before.scrub_writes);
  endtask

  function string entry_text(int kind, int group, int chan, int dev, int source, bit [31:0] addr);
    return $sformatf("type %0d group %0d channel %0d device %0d source %0d address %08h", kind, group, chan, dev,
                     source, addr);
  endfunction

  // Pops the whole log and compares it, group by group in event order, with the model's entries
  task check_log(string phase);
    bit          valid;
    bit [31:0]   info;
    bit [31:0]   addr;
    sf_ref_log_t expected[2][$];
    sf_ref_log_t want;
    int          entries;
    int          sources[4];
    int          group;
    bit [31:0]   status;

    foreach (env.ras.log[i]) expected[env.ras.log[i].group].push_back(env.ras.log[i]);
    entries = 0;
    sources = '{0, 0, 0, 0};
    for (int i = 0; i < 4 * ErrorLogDepth; i++) begin
      env.fw.log_pop(valid, info, addr);
      if (!valid) break;
      entries++;
      sources[info[13:12]]++;
      group = int'(info[0]);
      if (expected[group].size() == 0) begin
        sf_tb_report::error($sformatf("%s: log entry %s not expected", phase,
                                      entry_text(info[10:8], group, info[3:1], info[7:4], info[13:12], addr)));
        continue;
      end
      want = expected[group].pop_front();
      if (int'(info[10:8]) != want.kind || int'(info[3:1]) != want.chan || int'(info[13:12]) != want.source ||
          addr != 32'(want.addr) || (want.dev >= 0 && int'(info[7:4]) != want.dev))
        sf_tb_report::error($sformatf("%s: log entry %s, expected %s", phase,
                                      entry_text(info[10:8], group, info[3:1], info[7:4], info[13:12], addr),
                                      entry_text(want.kind, want.group, want.chan, want.dev, want.source,
                                                 32'(want.addr))));
    end
    for (int g = 0; g < 2; g++) begin
      if (expected[g].size() != 0)
        sf_tb_report::error($sformatf("%s: %0d log entries of group %0d missing, first %s", phase, expected[g].size(), g,
                                      entry_text(expected[g][0].kind, g, expected[g][0].chan, expected[g][0].dev,
                                                 expected[g][0].source, 32'(expected[g][0].addr))));
    end
    env.fw.read(SF_REG_LOG_STATUS, status);
    if (int'(status[31:16]) != counts_before.overflow)
      sf_tb_report::error($sformatf("%s: LOG_STATUS.OVERFLOW went from %0d to %0d", phase, counts_before.overflow,
                                    status[31:16]));
    $display("%s: %0d log entries (SOURCE host %0d, patrol %0d, demand %0d, rebuild %0d), %0d expected", phase,
             entries, sources[0], sources[1], sources[2], sources[3], env.ras.log.size());
  endtask

  function bit region_done(int count);
    for (int g = 0; g < 2; g++) if (reads_of(g, region_addr[g][count - 1]) == 0) return 0;
    return 1;
  endfunction

  // Patrol on until the first count lines of both groups have been read, then off and settled
  task patrol_until(int count, int limit);
    longint start;
    bit     done;
    start = env.now();
    env.fw.patrol = 1;
    env.fw.set_ras_ctrl();
    done = 0;
    while (!done && env.now() - start < limit) begin
      env.wait_cycles(16);
      done = region_done(count);
    end
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    if (!done)
      sf_tb_report::error($sformatf("patrol did not reach line %0d of both groups in %0d cycles (%0d and %0d lines read)",
                                    count - 1, limit, env.phy[reference_channel(-1)].dimm[0].rd_order.size(),
                                    env.phy[reference_channel(-1)].dimm[1].rd_order.size()));
    env.fw.wait_idle();
    env.wait_cycles(200);
    env.fw.wait_idle();
  endtask

  // Every visited line through the model from the bursts it held before the scrub, in visit order;
  // returns the lines a scrub must write back
  function int account_visits(int source, output int ue_lines);
    bit [639:0]    bursts[5];
    sf_ref_event_t ev;
    dram_addr_t    addr;
    int            written;
    written  = 0;
    ue_lines = 0;
    for (int g = 0; g < 2; g++) begin
      foreach (visits[g][i]) begin
        addr = dram_addr_t'(visits[g][i]);
        if (stored_before.exists({g[0], addr})) begin
          for (int c = 0; c < 5; c++) bursts[c] = stored_before[{g[0], addr}][c];
        end else begin
          stored(g, addr, bursts);
        end
        ev = env.ras.decode_event(bursts, g[0], addr);
        env.ras.account(ev, g[0], addr, source);
        if (ev.ue) ue_lines++;
        else written++;
      end
    end
    return written;
  endfunction

  // A visited line that is not UE was written back once as a full stripe with the reference data
  function int check_write_backs(string phase);
    bit [639:0]  expected[5];
    bit [639:0]  bursts[5];
    sf_axi_txn   values[$];
    bit [39:0]   line;
    bit          uneven;
    int          repaired;
    int          writes;
    dram_addr_t  addr;
    repaired = 0;
    for (int g = 0; g < 2; g++) begin
      foreach (visits[g][i]) begin
        addr = dram_addr_t'(visits[g][i]);
        line = env.map.encode(g[0], addr);
        writes = writes_of(g, addr, uneven);
        if (uneven) sf_tb_report::error($sformatf("%s: line %0h written on some channels only", phase, line));
        if (!env.sb.lines.exists(line)) begin
          if (writes != 0)
            sf_tb_report::error($sformatf("%s: never-written line %0h (group %0d, %08h) was written back", phase, line, g,
                                          32'(addr)));
          continue;
        end
        env.sb.final_values(line, values);
        if (values.size() != 1) continue;
        if (writes != 1)
          sf_tb_report::error($sformatf("%s: line %0h (group %0d, %08h) written %0d times by the scrub", phase, line, g,
                                        32'(addr), writes));
        env.code.stripe_bursts(values[0].data, g[0], addr, expected);
        stored(g, addr, bursts);
        for (int c = 0; c < 5; c++) begin
          if (env.in_service[c] && bursts[c] != expected[c])
            sf_tb_report::error($sformatf("%s: line %0h (group %0d, %08h) holds wrong data on channel %0d after the scrub",
                                          phase, line, g, 32'(addr), c));
        end
        if (stored_before.exists({g[0], addr})) begin
          for (int c = 0; c < 5; c++) if (stored_before[{g[0], addr}][c] != expected[c]) begin
            repaired++;
            break;
          end
        end
      end
    end
    return repaired;
  endfunction
endclass

// A device whose stored cells flipped, found and repaired by patrol
class test_patrol_device extends sf_scrub_test_base;
  localparam int Region = 64;
  localparam int Extra  = 16;

  function new();
    super.new("test_patrol_device");
    watchdog = 400000;
  endfunction

  function void configure();
    env.fw.patrol_interval = 24;
    env.fw.dev_threshold   = 1000;
  endfunction

  task body();
    int               chan;
    int               dev;
    bit [7:0]         pattern;
    int               corrupted[2];
    int               written;
    int               ue_lines;
    int               repaired;
    int               per_group[2];
    sf_scrub_counts_t counts;
    bit [31:0]        status;

    reset_cycle = env.now();
    env.fw.boot();
    make_region(Region + Extra);
    prefill();
    env.fw.wait_idle();

    // Up to ten lines per group, so the log takes every entry
    chan    = int'($urandom % 5);
    dev     = int'($urandom % 10);
    pattern = random_pattern();
    corrupted = '{0, 0};
    for (int g = 0; g < 2; g++) begin
      for (int i = 0; i < Region && corrupted[g] < 10; i++) begin
        if ($urandom % 4 != 0) continue;
        corrupt(g, region_addr[g][i], chan, dev, pattern);
        corrupted[g]++;
      end
    end
    sf_tb_report::info($sformatf("channel %0d device %0d flipped with %02h in %0d and %0d lines", chan, dev, pattern,
                                 corrupted[0], corrupted[1]));

    snapshot();
    begin_phase();
    track(1);
    patrol_until(Region, Region * env.fw.patrol_interval * 4 + 20000);
    collect_visits();
    written = account_visits(int'(SRC_PATROL), ue_lines);
    check_counts("patrol", written, visits[0].size() + visits[1].size(), 0, 0, counts);
    check_log("patrol");
    repaired = check_write_backs("patrol");
    $display("patrol: %0d and %0d lines visited, %0d written back, %0d UE, %0d repaired of %0d flipped",
             visits[0].size(), visits[1].size(), written, ue_lines, repaired, corrupted[0] + corrupted[1]);
    if (repaired != corrupted[0] + corrupted[1])
      sf_tb_report::error($sformatf("%0d lines repaired, %0d flipped", repaired, corrupted[0] + corrupted[1]));
    if (counts.patrol_mismatch != counts_before.patrol_mismatch)
      sf_tb_report::error("PATROL_MISMATCH counted without a pass started by PATROL_CMD");

    // Host reads of the repaired region are clean now
    track(0);
    begin_phase();
    env.sb.account_host = 1;
    read_pool("after the patrol", per_group);
    env.sb.account_host = 0;
    check_counts("reads after the patrol", 0, 0, 0, 0, counts);
    check_log("reads after the patrol");
    if (env.ras.line_ce != 0) sf_tb_report::error("model expects corrections after the repair");

    // A full pass restarts from the first line and counts no mismatch over a repaired region
    env.fw.patrol_interval = 64;
    env.fw.write(SF_REG_RAS_PATROL, env.fw.patrol_interval);
    track(1);
    env.fw.patrol_start();
    env.fw.read(SF_REG_PATROL_STATUS, status);
    if (!status[SF_REG_PATROL_STATUS_BUSY_LSB] || status[SF_REG_PATROL_STATUS_DONE_LSB])
      sf_tb_report::error($sformatf("PATROL_STATUS %0h after PATROL_CMD.START", status));
    read_counter(SF_REG_PATROL_MISMATCH, counts.patrol_mismatch);
    expect_count("PATROL_MISMATCH after PATROL_CMD.START", counts.patrol_mismatch, 0);
    for (int i = 0; i < 20000 && (reads_of(0, region_addr[0][Region - 1]) == 0 ||
                                  reads_of(1, region_addr[1][Region - 1]) == 0); i += 16) env.wait_cycles(16);
    collect_visits();
    for (int g = 0; g < 2; g++) begin
      if (visits[g].size() == 0 || visits[g][0] != 32'(region_addr[g][0]))
        sf_tb_report::error($sformatf("pass of group %0d did not start at the first line", g));
      foreach (visits[g][i])
        if (i < Region && visits[g][i] != 32'(region_addr[g][i]))
          sf_tb_report::error($sformatf("pass of group %0d visited %08h as line %0d, expected %08h", g, visits[g][i], i,
                                        32'(region_addr[g][i])));
    end
    read_counter(SF_REG_PATROL_MISMATCH, counts.patrol_mismatch);
    env.fw.read(SF_REG_PATROL_STATUS, status);
    $display("pass: %0d and %0d lines visited, PATROL_MISMATCH %0d, PATROL_STATUS %0h", visits[0].size(),
             visits[1].size(), counts.patrol_mismatch, status);
    expect_count("PATROL_MISMATCH over the repaired region", counts.patrol_mismatch, 0);
    if (!status[SF_REG_PATROL_STATUS_BUSY_LSB]) sf_tb_report::error("PATROL_STATUS.BUSY clear during the pass");
    track(0);
  endtask
endclass

// SOURCE of the log: 0 for a host read, 2 for its demand scrub, 1 for patrol
class test_scrub_source extends sf_scrub_test_base;
  localparam int Region = 8;

  function new();
    super.new("test_scrub_source");
    watchdog = 200000;
  endfunction

  function void configure();
    env.fw.patrol_interval = 32;
    env.fw.demand          = 1;
    env.fw.dev_threshold   = 1000;
  endfunction

  task body();
    int               chan;
    int               dev;
    bit [7:0]         pattern;
    int               host_line;
    int               patrol_line;
    bit [639:0]       bursts[5];
    sf_ref_event_t    ev;
    sf_axi_txn        read;
    sf_scrub_counts_t counts;
    int               written;
    int               ue_lines;

    reset_cycle = env.now();
    env.fw.boot();
    make_region(Region + 8);
    prefill();
    env.fw.wait_idle();

    chan        = int'($urandom % 5);
    dev         = int'($urandom % 10);
    pattern     = random_pattern();
    host_line   = int'($urandom % Region);
    patrol_line = (host_line + 1 + int'($urandom % (Region - 1))) % Region;
    corrupt(0, region_addr[0][host_line], chan, dev, pattern);
    corrupt(1, region_addr[1][patrol_line], chan, dev, pattern);
    snapshot();

    // Host read, then the demand scrub reads the line again and repairs it
    begin_phase();
    track(1);
    stored(0, region_addr[0][host_line], bursts);
    ev = env.ras.decode_event(bursts, 1'b0, region_addr[0][host_line]);
    env.ras.account(ev, 1'b0, region_addr[0][host_line], int'(SRC_HOST));
    env.ras.account(ev, 1'b0, region_addr[0][host_line], int'(SRC_DEMAND));
    read = env.read_line(0, region[0][host_line], 8'h11);
    env.wait_done(read, 5000);
    env.wait_cycles(300);
    env.fw.wait_idle();
    read = env.read_line(1, region[0][host_line], 8'h12);
    env.wait_done(read, 5000);
    env.wait_cycles(100);
    if (env.phy[reference_channel(-1)].dimm[0].reads_at(region_addr[0][host_line]) != 3)
      sf_tb_report::error($sformatf("line read %0d times, two host reads and one demand scrub expected",
                                    env.phy[reference_channel(-1)].dimm[0].reads_at(region_addr[0][host_line])));
    check_counts("demand", 1, 0, 1, 0, counts);
    check_log("demand");

    // Patrol over the region finds the other line
    begin_phase();
    track(1);
    stored_before.delete();
    snapshot();
    patrol_until(Region, Region * env.fw.patrol_interval * 4 + 20000);
    collect_visits();
    written = account_visits(int'(SRC_PATROL), ue_lines);
    check_counts("patrol", written, visits[0].size() + visits[1].size(), 0, 0, counts);
    check_log("patrol");
    void'(check_write_backs("patrol"));
    track(0);
  endtask
endclass

// Demand scrub under a firmware-killed dead channel queues nothing and costs nothing
class test_demand_dead_channel extends test_kill_throughput;
  function new();
    super.new();
    name     = "test_demand_dead_channel";
    watchdog = 900000;
  endfunction

  task demand_counts(output int queued, output int dropped, output int line_ce);
    bit [31:0] value;
    env.fw.read(SF_REG_DEMAND_QUEUED, value);
    queued = int'(value);
    env.fw.read(SF_REG_DEMAND_DROPPED, value);
    dropped = int'(value);
    env.fw.read(SF_REG_LINE_CE, value);
    line_ce = int'(value);
  endtask

  task body();
    real healthy;
    real degraded;
    int  healthy_latency;
    int  degraded_latency;
    int  chan;
    int  queued;
    int  dropped;
    int  line_ce;
    int  counts[8];
    int  alerts[5];
    int  kills[5];
    int  lost;

    env.fw.boot();
    make_pool(512);
    prefill();
    make_stream(3000);
    start_watch();
    id_count = 256;

    measure("healthy, demand scrub on", healthy, healthy_latency);
    if (healthy <= 0.0) sf_tb_report::fail("no read throughput in the healthy run");
    demand_counts(queued, dropped, line_ce);
    $display("healthy: DEMAND_QUEUED %0d, DEMAND_DROPPED %0d, LINE_CE %0d", queued, dropped, line_ce);
    if (queued != 0 || dropped != 0) sf_tb_report::error("demand scrubs asked for with no fault");

    // Firmware kill first, then the DIMMs turn to garbage, so no read ever sees them in service
    chan = int'($urandom % 5);
    env.kill_channel(chan);
    env.dead_channel(chan, 1);
    traffic(40);
    env.drain(50000);
    env.wait_cycles(64);
    read_log(counts, alerts, kills, lost);
    measure($sformatf("channel %0d killed, demand scrub on", chan), degraded, degraded_latency);
    compare("killed channel with demand scrub", healthy, healthy_latency, degraded, degraded_latency);

    demand_counts(queued, dropped, line_ce);
    read_log(counts, alerts, kills, lost);
    $display("degraded: DEMAND_QUEUED %0d, DEMAND_DROPPED %0d, LINE_CE %0d, %0d log entries", queued, dropped, line_ce,
             counts[ERR_CE] + counts[ERR_UE] + counts[ERR_MISMATCH]);
    if (queued != 0) sf_tb_report::error($sformatf("DEMAND_QUEUED is %0d with a killed channel", queued));
    if (dropped != 0) sf_tb_report::error($sformatf("DEMAND_DROPPED is %0d with a killed channel", dropped));
    if (line_ce != 0) sf_tb_report::error($sformatf("LINE_CE is %0d with only a killed channel", line_ce));
    if (counts[ERR_CE] + counts[ERR_UE] + counts[ERR_MISMATCH] != 0)
      sf_tb_report::error("line entries in the log with only a killed channel");
  endtask
endclass

// One demand scrub per line through the recent-line filter, and DEMAND_CAP per 1024-cycle window
class test_demand_cap extends sf_scrub_test_base;
  localparam int Burst = 48;
  localparam int Cap   = 3;

  bit [39:0] fresh[$];

  function new();
    super.new("test_demand_cap");
    watchdog = 600000;
  endfunction

  function void configure();
    env.fw.demand        = 1;
    env.fw.demand_cap    = 255;
    env.fw.dev_threshold = 0;
  endfunction

  // Reads one line and waits for its demand scrub to settle
  task read_single(bit [39:0] line, int port);
    sf_axi_txn read;
    read = env.read_line(port, line, 8'(port));
    env.wait_done(read, 5000);
    if (read.resp != 2'b00) sf_tb_report::error($sformatf("read of line %0h returned %0d", line, read.resp));
    env.wait_cycles(150);
  endtask

  task demand_delta(output int queued, output int dropped);
    sf_scrub_counts_t now;
    read_counter(SF_REG_DEMAND_QUEUED, now.demand_queued);
    read_counter(SF_REG_DEMAND_DROPPED, now.demand_dropped);
    queued  = now.demand_queued - counts_before.demand_queued;
    dropped = now.demand_dropped - counts_before.demand_dropped;
  endtask

  // Burst of distinct lines on all ports; windows counts the 1024-cycle windows their events fall in
  task burst(int first, int count, output int windows);
    sf_axi_txn reads[$];
    longint    earliest;
    longint    latest;
    for (int i = first; i < first + count; i++) reads.push_back(env.read_line(i % 4, fresh[i], 8'(i)));
    env.drain(50000);
    earliest = -1;
    latest   = -1;
    foreach (reads[i]) begin
      if (reads[i].resp != 2'b00) sf_tb_report::error($sformatf("burst read of line %0h returned %0d", reads[i].line,
                                                               reads[i].resp));
      if (earliest < 0 || reads[i].first_r_time < earliest) earliest = reads[i].first_r_time;
      if (reads[i].first_r_time > latest) latest = reads[i].first_r_time;
    end

    // The RAS unit takes the event a few cycles before the first R beat
    windows = int'((latest - reset_cycle) / 1024 - (earliest - 16 - reset_cycle) / 1024) + 1;
    env.wait_cycles(600);
  endtask

  task body();
    int               chan;
    int               dev;
    bit [39:0]        first_lines[$];
    bit [39:0]        other;
    int               queued;
    int               dropped;
    int               windows;
    int               host_reads;
    int               queued_total;
    sf_scrub_counts_t counts;
    bit               line_group;
    dram_addr_t       addr;

    reset_cycle = env.now();
    env.fw.boot();

    // Twenty lines of group 0, one of group 1, and fresh lines for the bursts
    while (first_lines.size() < 20) begin
      bit [39:0] line;
      line = env.map.random_line();
      env.map.decode(line, line_group, addr);
      if (line_group) continue;
      foreach (first_lines[i]) if (first_lines[i] == line) line_group = 1;
      if (!line_group) first_lines.push_back(line);
    end
    do begin
      other = env.map.random_line();
      env.map.decode(other, line_group, addr);
    end while (!line_group);
    for (int i = 0; i < 3 * Burst + 4; i++) fresh.push_back(env.map.random_line());
    pool.delete();
    foreach (first_lines[i]) pool.push_back(first_lines[i]);
    pool.push_back(other);
    foreach (fresh[i]) pool.push_back(fresh[i]);
    prefill();
    env.fw.wait_idle();

    chan = int'($urandom % 5);
    dev  = int'($urandom % 10);
    env.device_fault(-1, chan, dev, fixed_kind(), random_pattern());
    sf_tb_report::info($sformatf("channel %0d device %0d fails (%s), unmarked", chan, dev,
                                 kind_names[env.ras.dev_kind[0][chan][dev]]));

    // Recent-line filter: the last 16 lines queued in a group are dropped, older ones queue again
    begin_phase();
    host_reads = 0;
    foreach (first_lines[i]) read_single(first_lines[i], i % 4);
    for (int i = 19; i >= 4; i--) read_single(first_lines[i], i % 4);
    read_single(first_lines[0], 1);
    read_single(other, 2);
    read_single(other, 3);
    read_single(first_lines[0], 0);
    host_reads = 20 + 16 + 4;
    demand_delta(queued, dropped);
    $display("filter: %0d host reads, DEMAND_QUEUED +%0d (22 expected), DEMAND_DROPPED +%0d (18 expected)", host_reads,
             queued, dropped);
    expect_count("filter: DEMAND_QUEUED increase", queued, 22);
    expect_count("filter: DEMAND_DROPPED increase", dropped, 18);

    // Every host read and every demand scrub read corrects the device, and every scrub writes back
    read_counts(counts);
    expect_count("filter: LINE_CE increase", counts.line_ce - counts_before.line_ce, host_reads + queued);
    expect_count("filter: SCRUB_WRITES increase", counts.scrub_writes - counts_before.scrub_writes, queued);
    expect_count($sformatf("filter: CHAN_CE%0d increase", chan), counts.chan_ce[chan] - counts_before.chan_ce[chan],
                 host_reads + queued);
    begin
      bit [31:0] info;
      bit [31:0] log_addr;
      bit        valid;
      int        sources[4];
      sources = '{0, 0, 0, 0};
      for (int i = 0; i < 4 * ErrorLogDepth; i++) begin
        env.fw.log_pop(valid, info, log_addr);
        if (!valid) break;
        sources[info[13:12]]++;
      end
      $display("filter: log holds %0d host and %0d demand entries, OVERFLOW +%0d", sources[0], sources[2],
               counts.overflow - counts_before.overflow);
      expect_count("filter: log entries plus OVERFLOW", sources[0] + sources[2] + sources[1] + sources[3] +
                   counts.overflow - counts_before.overflow, host_reads + queued);
      if (sources[1] != 0 || sources[3] != 0) sf_tb_report::error("filter: patrol or rebuild entries in the log");
      if (counts.overflow == counts_before.overflow && sources[2] != queued)
        sf_tb_report::error($sformatf("filter: %0d demand entries for %0d demand scrubs", sources[2], queued));
    end

    // Cap: bursts of fresh lines, at most Cap queued in each window they touch
    env.fw.demand_cap = Cap;
    env.fw.set_ras_ctrl();
    queued_total = 0;
    for (int round = 0; round < 3; round++) begin
      begin_phase();
      burst(round * Burst, Burst, windows);
      demand_delta(queued, dropped);
      $display("cap %0d, burst %0d: %0d reads over %0d windows, DEMAND_QUEUED +%0d, DEMAND_DROPPED +%0d", Cap, round,
               Burst, windows, queued, dropped);
      if (queued + dropped != Burst)
        sf_tb_report::error($sformatf("burst %0d: %0d queued and %0d dropped for %0d requests", round, queued, dropped,
                                      Burst));
      if (queued > Cap * windows || queued < Cap)
        sf_tb_report::error($sformatf("burst %0d: %0d queued over %0d windows with DEMAND_CAP %0d", round, queued,
                                      windows, Cap));
      read_counts(counts);
      expect_count("cap: SCRUB_WRITES increase", counts.scrub_writes - counts_before.scrub_writes, queued);
      queued_total += queued;
      env.wait_cycles(2048);
    end

    // A cap of zero queues nothing
    env.fw.demand_cap = 0;
    env.fw.set_ras_ctrl();
    begin_phase();
    for (int i = 3 * Burst; i < 3 * Burst + 4; i++) read_single(fresh[i], i % 4);
    demand_delta(queued, dropped);
    $display("cap 0: DEMAND_QUEUED +%0d, DEMAND_DROPPED +%0d", queued, dropped);
    expect_count("cap 0: DEMAND_QUEUED increase", queued, 0);
    expect_count("cap 0: DEMAND_DROPPED increase", dropped, 4);
    env.device_fault(-1, chan, dev, 0, 0);
  endtask
endclass

// A third device fails behind two marks while patrol runs
class test_third_device_patrol extends sf_scrub_test_base;
  localparam int Region = 24;
  localparam int Extra  = 8;

  function new();
    super.new("test_third_device_patrol");
    watchdog = 900000;
  endfunction

  function void configure();
    env.fw.auto_mark       = 1;
    env.fw.dev_threshold   = 6;
    env.fw.dev_leak        = 16'hffff;
    env.fw.chan_threshold  = 24;
    env.fw.chan_leak       = 16'hffff;
    env.fw.patrol_interval = 32;
  endfunction

  task body();
    int               kind_third;
    int               written;
    int               ue_lines;
    int               per_group[2];
    sf_scrub_counts_t counts;
    bit [31:0]        mark;
    bit [31:0]        state;
    bit [39:0]        both[$];
    bit [639:0]       bursts[5];
    sf_ref_event_t    ev;
    int               pass_mismatch;
    int               low;
    int               high;
    bit               fail;

    reset_cycle = env.now();
    env.fw.boot();
    make_region(Region + Extra);
    prefill();
    env.fw.wait_idle();
    start_watch();

    // Marks are taken with host reads of group 0 lines only
    both = pool;
    pool.delete();
    foreach (region[0][i]) pool.push_back(region[0][i]);
    take_two_marks();
    pool = both;

    do dev_third = int'($urandom % 10); while (dev_third == dev_first || dev_third == dev_second);
    kind_third = fixed_kind();
    env.device_fault(0, marked_chan, dev_third, kind_third, random_pattern());
    sf_tb_report::info($sformatf("channel %0d device %0d fails (%s) with devices %0d and %0d marked", marked_chan,
                                 dev_third, kind_names[kind_third], dev_first, dev_second));

    // Continuous patrol over the region, counted against the model
    snapshot();
    begin_phase();
    track(1);
    patrol_until(Region, Region * env.fw.patrol_interval * 4 + 20000);
    collect_visits();
    written = account_visits(int'(SRC_PATROL), ue_lines);
    check_counts("patrol", written, visits[0].size() + visits[1].size(), 0, 0, counts);
    check_log("patrol");
    void'(check_write_backs("patrol"));
    $display("patrol: %0d and %0d lines visited, %0d written back, %0d UE, third device DEV_CE +%0d",
             visits[0].size(), visits[1].size(), written, ue_lines, env.ras.dev_ce[0][0][marked_chan][dev_third]);
    track(0);

    // Host reads with patrol still on: every line correct, never wrong data as OKAY
    env.fw.patrol = 1;
    env.fw.set_ras_ctrl();
    for (int pass = 0; pass < 2; pass++) read_pool("third device with patrol", per_group);
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    env.fw.wait_idle();

    read_mark(0, marked_chan, mark);
    if (mark[12:0] != two_marks())
      sf_tb_report::error($sformatf("MARK of channel %0d changed to %04h", marked_chan, mark));
    read_chan_state(state);
    $display("third device: CHAN_STATE %03h, MARK %04h, %0d SLVERR reads", state, mark, env.sb.reads_ue);
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
    check_chan_states(5'b00000);

    // A pass started by PATROL_CMD counts the lines whose parity check fails. Lines past the region
    // are written too, so a step still in flight when we read can only add a line we know.
    track(1);
    env.fw.patrol_start();
    for (int i = 0; i < 40000 && !region_done(Region); i += 16) env.wait_cycles(16);
    env.wait_cycles(100);
    read_counter(SF_REG_PATROL_MISMATCH, pass_mismatch);
    collect_visits();
    low  = 0;
    high = 0;
    for (int g = 0; g < 2; g++) begin
      foreach (visits[g][i]) begin
        stored(g, dram_addr_t'(visits[g][i]), bursts);
        ev   = env.ras.decode_event(bursts, g[0], dram_addr_t'(visits[g][i]));
        fail = ev.mismatch;
        for (int c = 0; c < 5; c++) if (ev.suspect[c]) fail = 1;
        if (fail && i < Region) low++;
        if (fail) high++;
      end
    end
    $display("pass: %0d and %0d lines visited, PATROL_MISMATCH %0d, %0d to %0d expected", visits[0].size(),
             visits[1].size(), pass_mismatch, low, high);
    if (pass_mismatch < low || pass_mismatch > high)
      sf_tb_report::error($sformatf("PATROL_MISMATCH is %0d after the region, %0d to %0d expected", pass_mismatch, low,
                                    high));
    track(0);

    // The pass goes on over never-written lines. A long interval lets the groups go idle for the
    // end-of-test checks.
    env.fw.write(SF_REG_RAS_PATROL, 16'hffff);
  endtask
endclass

// Patrol across random CA-parity and write-CRC alerts, with host writes to the same lines
class test_patrol_alert extends sf_scrub_test_base;
  localparam int Region = 160;

  function new();
    super.new("test_patrol_alert");
    watchdog = 600000;
  endfunction

  function void configure();
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 8 + int'($urandom % 17);
    random_alert_timing();
    env.fw.patrol_interval = 12;
  endfunction

  task body();
    int               injections;
    int               chan;
    int               group;
    int               roll;
    int               missed;
    bit               hit;
    int               ue_lines;
    int               visited;
    sf_scrub_counts_t counts;
    bit [31:0]        status;

    sf_tb_report::info(alert_timing());
    reset_cycle = env.now();
    env.fw.boot();
    make_region(Region + 32);
    prefill();
    env.fw.wait_idle();
    start_watch();
    begin_phase();
    track(1);

    // Host writes over the region while patrol walks it. No host reads, so every RD the DIMMs see
    // belongs to a patrol step.
    set_backpressure(90, 2);
    write_pct = 100;
    id_count  = 8;
    depth     = 4;
    traffic_background(1000000);
    env.fw.patrol = 1;
    env.fw.set_ras_ctrl();

    // Errors until patrol has passed the region, at most 24
    injections = 0;
    missed     = 0;
    while (injections < 24 && !region_done(Region)) begin
      injections++;
      env.wait_cycles(40 + int'($urandom % 120));
      chan  = random_channel();
      group = int'($urandom % 2);
      roll  = int'($urandom % 100);
      if (roll < 30) begin
        env.phy[chan].dimm[group].inject_ca_parity();
        hit = 1;
      end else if (roll < 70) begin
        aim(chan, group, TargetCrc, 2000, hit);
      end else begin
        aim(chan, group, TargetRead, 2000, hit);
      end
      if (!hit) missed++;
    end
    while (!region_done(Region)) env.wait_cycles(16);
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain();
    env.fw.wait_idle();
    env.wait_cycles(200);

    collect_visits();
    visited  = visits[0].size() + visits[1].size();
    ue_lines = 0;
    for (int g = 0; g < 2; g++)
      foreach (visits[g][i]) if (!env.sb.lines.exists(env.map.encode(g[0], dram_addr_t'(visits[g][i])))) ue_lines++;
    read_counts(counts);
    $display("%0d CA-parity and %0d write-CRC alerts raised, hits on RD %0d, CRC %0d, %0d aims missed",
             alert_count(0), alert_count(1), hits[TargetRead], hits[TargetCrc], missed);
    $display("patrol: %0d lines visited (%0d never written), PATROL_STEPS +%0d, SCRUB_WRITES +%0d, LINE_CE +%0d, LINE_UE +%0d",
             visited, ue_lines,
             counts.patrol_steps - counts_before.patrol_steps, counts.scrub_writes - counts_before.scrub_writes,
             counts.line_ce - counts_before.line_ce, counts.line_ue - counts_before.line_ue);
    if (alert_count(0) == 0 || alert_count(1) == 0) sf_tb_report::error("not every alert kind was raised");
    expect_count("PATROL_STEPS increase", counts.patrol_steps - counts_before.patrol_steps, visited);
    expect_count("LINE_CE increase", counts.line_ce - counts_before.line_ce, 0);
    expect_count("LINE_UE increase (never-written lines visited)", counts.line_ue - counts_before.line_ue, ue_lines);
    if (counts.scrub_writes - counts_before.scrub_writes > visited - ue_lines)
      sf_tb_report::error("more scrub write-backs than patrol steps");
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_ALERT_LSB]) sf_tb_report::error("IRQ_STATUS.ALERT not set after alert retries");
    check_chan_states(5'b00000);
    track(0);

    write_pct = 0;
    read_back("after patrol and alerts");
  endtask
endclass

// test_rebuild_full at the smallest population the POP fields hold, so the whole walk and the
// patrol pass fit in the suite. Patrol then runs on past the last line, so both groups wrap.
class test_rebuild_smallest extends test_rebuild_full;
  localparam int SmallestRowBits = 0;
  localparam int SmallestBgLog2  = 0;

  function new();
    super.new();
    name          = "test_rebuild_smallest";
    full_row_bits = SmallestRowBits;
    walk_limit    = 64'd2_000_000;
    patrol_limit  = 64'd1_000_000;
    watchdog      = 4000000;
  endfunction

  // +FULL_BG_LOG2 tries other bank-group counts
  function void configure();
    int bg_log2;
    super.configure();
    bg_log2 = SmallestBgLog2;
    void'($value$plusargs("FULL_BG_LOG2=%d", bg_log2));
    env.dcfg.bg_log2 = bg_log2;
    env.map.set_layout(env.dcfg.pop(), 0);
  endfunction

  task body();
    super.body();
    patrol_wrap();
  endtask

  task read_counter(int unsigned addr, output longint count);
    bit [31:0] value;
    env.fw.read(addr, value);
    count = longint'(value);
  endtask

  // Patrol at INTERVAL 1 until each group has gone once round and a little further. Every line
  // holds a valid stripe, so no visit is UE or finds a suspect channel.
  task patrol_wrap();
    longint steps_before;
    longint steps;
    longint line_ue[2];
    longint chan_ue[5][2];
    longint start;
    longint needed;
    needed = 2 * group_lines() + 256;
    read_counter(SF_REG_PATROL_STEPS, steps_before);
    read_counter(SF_REG_LINE_UE, line_ue[0]);
    for (int c = 0; c < 5; c++) read_counter(SF_REG_CHAN_UE0 + 4 * c, chan_ue[c][0]);
    env.fw.patrol = 1;
    env.fw.set_ras_ctrl();
    start = env.now();
    do begin
      env.wait_cycles(1024);
      read_counter(SF_REG_PATROL_STEPS, steps);
    end while (steps - steps_before < needed && env.now() - start < patrol_limit);
    env.fw.patrol = 0;
    env.fw.set_ras_ctrl();
    env.fw.wait_idle();
    read_counter(SF_REG_PATROL_STEPS, steps);
    read_counter(SF_REG_LINE_UE, line_ue[1]);
    for (int c = 0; c < 5; c++) read_counter(SF_REG_CHAN_UE0 + 4 * c, chan_ue[c][1]);
    $display("patrol past the last line: %0d steps in %0d cycles for %0d lines, LINE_UE up by %0d", steps - steps_before,
             env.now() - start, 2 * group_lines(), line_ue[1] - line_ue[0]);
    if (steps - steps_before < needed)
      sf_tb_report::error($sformatf("patrol made %0d steps in %0d cycles, %0d needed to wrap", steps - steps_before,
                                    patrol_limit, needed));
    if (line_ue[1] != line_ue[0])
      sf_tb_report::error($sformatf("patrol after the pass read %0d UE lines", line_ue[1] - line_ue[0]));
    for (int c = 0; c < 5; c++)
      if (chan_ue[c][1] != chan_ue[c][0])
        sf_tb_report::error($sformatf("patrol after the pass found channel %0d suspect on %0d lines", c,
                                      chan_ue[c][1] - chan_ue[c][0]));
    check_every_line();
  endtask
endclass

function automatic sf_test_base sf_test_create_scrub(string name);
  test_patrol_device       patrol_device;
  test_scrub_source        scrub_source;
  test_demand_dead_channel demand_dead;
  test_demand_cap          demand_cap;
  test_third_device_patrol third_patrol;
  test_patrol_alert        patrol_alert;
  test_rebuild_smallest    smallest;
  case (name)
    "test_patrol_device":       begin patrol_device = new(); return patrol_device; end
    "test_scrub_source":        begin scrub_source = new(); return scrub_source; end
    "test_demand_dead_channel": begin demand_dead = new(); return demand_dead; end
    "test_demand_cap":          begin demand_cap = new(); return demand_cap; end
    "test_third_device_patrol": begin third_patrol = new(); return third_patrol; end
    "test_patrol_alert":        begin patrol_alert = new(); return patrol_alert; end
    "test_rebuild_smallest":    begin smallest = new(); return smallest; end
    default: return null;
  endcase
endfunction
