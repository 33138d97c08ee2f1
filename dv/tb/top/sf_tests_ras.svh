// Marks, buckets and device faults with and without a dead channel

virtual class sf_ras_test_base extends sf_alert_test_base;
  string kind_names[6] = '{"none", "XOR pattern", "stuck-at-0", "stuck-at-1", "random", "single lane"};

  // Channel and devices of the mark tests, all in group 0 rank 0
  int marked_chan;
  int dev_first;
  int dev_second;
  int dev_third;
  int kind_first;
  int kind_second;

  function new(string name);
    super.new(name);
  endfunction

  function int random_kind();
    return 1 + int'($urandom % 5);
  endfunction

  function bit [7:0] random_pattern();
    return 8'(1 + $urandom % 255);
  endfunction

  function void make_group_pool(int group, int count);
    bit [39:0]  line;
    bit         line_group;
    dram_addr_t addr;
    pool.delete();
    while (pool.size() < count) begin
      line = env.map.random_line();
      env.map.decode(line, line_group, addr);
      if (int'(line_group) == group) pool.push_back(line);
    end
  endfunction

  // Pool lines alternate between the groups
  function void make_balanced_pool(int per_group);
    bit [39:0]  line;
    bit         line_group;
    dram_addr_t addr;
    int         count[2];
    pool.delete();
    count = '{0, 0};
    while (count[0] < per_group || count[1] < per_group) begin
      line = env.map.random_line();
      env.map.decode(line, line_group, addr);
      if (count[line_group] >= per_group) continue;
      count[line_group]++;
      pool.push_back(line);
    end
  endfunction

  function int pool_group(int index);
    bit         line_group;
    dram_addr_t addr;
    env.map.decode(pool[index], line_group, addr);
    return int'(line_group);
  endfunction

  // Every pool line read once over all ports; a response other than OKAY is an error
  task read_pool(string what, output int per_group[2]);
    sf_axi_txn reads[$];
    int        bad;
    per_group = '{0, 0};
    foreach (pool[i]) begin
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      reads.push_back(env.read_line(i % 4, pool[i], random_id()));
      per_group[pool_group(i)]++;
    end
    env.drain();
    bad = 0;
    foreach (reads[i]) if (reads[i].resp != 2'b00) bad++;
    if (bad != 0) sf_tb_report::error($sformatf("%s: %0d of %0d reads not OKAY", what, bad, reads.size()));
  endtask

  // Pool lines first to first + count - 1 read one at a time, so no line is in flight afterwards
  task read_one_by_one(int first, int count, string what);
    sf_axi_txn read;
    for (int i = first; i < first + count; i++) begin
      read = env.read_line(0, pool[i % pool.size()], 8'(i));
      env.wait_done(read, 5000);
      if (read.resp != 2'b00)
        sf_tb_report::error($sformatf("%s: read of line %0h returned response %0d", what, read.line, read.resp));
    end
  endtask

  // Register access
  task read_mark(int group, int chan, output bit [31:0] value);
    env.fw.read(SF_REG_MARK_BASE + 4 * (group * 20 + chan), value);
  endtask

  task read_dev_ce(int group, int chan, int dev, output int count);
    bit [31:0] value;
    env.fw.read(SF_REG_DEV_CE_BASE + 4 * ((group * 4 * 5 + chan) * 10 + dev), value);
    count = int'(value[15:0]);
  endtask

  task read_counter(int unsigned addr, output int count);
    bit [31:0] value;
    env.fw.read(addr, value);
    count = int'(value);
  endtask

  task read_chan_state(output bit [31:0] state);
    env.fw.read(SF_REG_CHAN_STATE, state);
  endtask

  function bit [12:0] two_marks();
    return {1'b1, 4'(dev_second), 3'b0, 1'b1, 4'(dev_first)};
  endfunction

  function void watch_all_kills();
    for (int c = 0; c < 5; c++) watch_kill[c] = !env.killed[c];
  endfunction

  // The design charges one count per corrected line, so the mark must appear with exactly the
  // threshold'th line. Lines are read one at a time to keep later lines out of the bucket.
  task take_mark(int slot, int dev, string what);
    int        threshold;
    int        count_before;
    int        count;
    bit [31:0] mark;
    threshold = env.fw.dev_threshold;
    read_dev_ce(0, marked_chan, dev, count_before);

    read_one_by_one(0, threshold - 1, what);
    read_dev_ce(0, marked_chan, dev, count);
    read_mark(0, marked_chan, mark);
    if (count != count_before + threshold - 1)
      sf_tb_report::error($sformatf("%s: DEV_CE of channel %0d device %0d went from %0d to %0d over %0d lines", what,
                                    marked_chan, dev, count_before, count, threshold - 1));
    if (mark[4 + 8 * slot])
      sf_tb_report::error($sformatf("%s: mark %0d taken below the threshold (MARK %04h)", what, slot, mark));

    read_one_by_one(threshold - 1, 1, what);
    read_dev_ce(0, marked_chan, dev, count);
    read_mark(0, marked_chan, mark);
    if (count != count_before + threshold)
      sf_tb_report::error($sformatf("%s: DEV_CE of channel %0d device %0d is %0d, expected %0d", what, marked_chan, dev,
                                    count, count_before + threshold));
    if (!mark[4 + 8 * slot] || mark[8 * slot +: 4] != 4'(dev))
      sf_tb_report::error($sformatf("%s: MARK of group 0 channel %0d reads %04h at the threshold, mark %0d on device %0d expected",
                                    what, marked_chan, mark, slot, dev));
    else sf_tb_report::info($sformatf("%s: mark %0d on channel %0d device %0d (MARK %04h)", what, slot, marked_chan, dev, mark));
    env.ras.set_mark(0, 0, marked_chan, dev);
  endtask

  // Two devices of one channel fail in turn and each takes a mark
  task take_two_marks();
    int        per_group[2];
    int        count;
    int        marked_count;
    int        suspect_before;
    int        suspect_after;
    bit [31:0] status;
    bit [31:0] mark;

    marked_chan = int'($urandom % 5);
    dev_first   = int'($urandom % 10);
    dev_second  = (dev_first + 1 + int'($urandom % 9)) % 10;
    kind_first  = random_kind();
    kind_second = random_kind();

    env.fw.write(SF_REG_IRQ_STATUS, '1);
    env.device_fault(0, marked_chan, dev_first, kind_first, random_pattern());
    sf_tb_report::info($sformatf("channel %0d device %0d fails (%s)", marked_chan, dev_first, kind_names[kind_first]));
    take_mark(0, dev_first, "first device");
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_MARK_LSB]) sf_tb_report::error("IRQ_STATUS.MARK not set by the first mark");
    for (int pass = 0; pass < 2; pass++) read_pool("one mark", per_group);
    check_chan_states(5'b00000);

    read_dev_ce(0, marked_chan, dev_first, marked_count);
    read_counter(SF_REG_CHAN_UE0 + 4 * marked_chan, suspect_before);
    env.fw.write(SF_REG_IRQ_STATUS, '1);
    env.device_fault(0, marked_chan, dev_second, kind_second, random_pattern());
    sf_tb_report::info($sformatf("channel %0d device %0d fails (%s)", marked_chan, dev_second, kind_names[kind_second]));
    take_mark(1, dev_second, "second device");
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_MARK_LSB]) sf_tb_report::error("IRQ_STATUS.MARK not set by the second mark");
    read_counter(SF_REG_CHAN_UE0 + 4 * marked_chan, suspect_after);
    sf_tb_report::info($sformatf("%0d suspect lines in channel %0d before the second mark", suspect_after - suspect_before,
                                 marked_chan));

    // Both marks in use: clean reads, and marked devices charge nothing
    for (int pass = 0; pass < 2; pass++) read_pool("two marks", per_group);
    check_chan_states(5'b00000);
    read_dev_ce(0, marked_chan, dev_first, count);
    if (count != marked_count)
      sf_tb_report::error($sformatf("marked device %0d of channel %0d charged: DEV_CE %0d, was %0d", dev_first, marked_chan,
                                    count, marked_count));
    read_mark(0, marked_chan, mark);
    if (mark[12:0] != two_marks())
      sf_tb_report::error($sformatf("MARK of channel %0d reads %04h with devices %0d and %0d marked", marked_chan, mark,
                                    dev_first, dev_second));
  endtask
endclass

class test_second_mark extends sf_ras_test_base;
  function new();
    super.new("test_second_mark");
    watchdog = 600000;
  endfunction

  function void configure();
    env.fw.auto_mark      = 1;
    env.fw.auto_kill      = 1;
    env.fw.dev_threshold  = 6;
    env.fw.dev_leak       = 16'hffff;
    env.fw.chan_threshold = 24;
    env.fw.chan_leak      = 16'hffff;
  endfunction

  task body();
    int        other;
    int        per_group[2];
    int        counts[8];
    int        alerts[5];
    int        kills[5];
    int        lost;
    bit [31:0] mark;
    bit [31:0] status;
    bit [4:0]  expect_killed;

    env.fw.boot();
    make_group_pool(0, 48);
    prefill();
    start_watch();
    watch_all_kills();

    take_two_marks();

    // Writes and reads with a second channel out
    other = (marked_chan + 1 + int'($urandom % 4)) % 5;
    watch_kill[other] = 0;
    clear_log_and_irq();
    env.kill_channel(other);
    sf_tb_report::info($sformatf("channel %0d killed by firmware", other));
    write_pct = 25;
    traffic(48);
    env.drain();
    for (int pass = 0; pass < 3; pass++) read_pool("two marks and a killed channel", per_group);
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (status[SF_REG_IRQ_STATUS_CHAN_KILL_LSB] || status[SF_REG_IRQ_STATUS_SECOND_CHAN_LSB])
      sf_tb_report::error($sformatf("IRQ_STATUS %03h after a firmware kill", status));
    read_log(counts, alerts, kills, lost);
    if (counts[ERR_CHAN_KILL] != 0 || counts[ERR_CE] != 0 || counts[ERR_UE] != 0)
      sf_tb_report::error($sformatf("log after the firmware kill: %0d kill, %0d CE, %0d UE entries",
                                    counts[ERR_CHAN_KILL], counts[ERR_CE], counts[ERR_UE]));
    expect_killed = '0;
    expect_killed[other] = 1'b1;
    check_chan_states(expect_killed);
    read_mark(0, marked_chan, mark);
    if (mark[12:0] != two_marks())
      sf_tb_report::error($sformatf("MARK of channel %0d reads %04h after the kill", marked_chan, mark));
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
  endtask
endclass

class test_third_device extends sf_ras_test_base;
  function new();
    super.new("test_third_device");
    watchdog = 900000;
  endfunction

  function void configure();
    env.fw.auto_mark      = 1;
    env.fw.auto_kill      = 1;
    env.fw.dev_threshold  = 6;
    env.fw.dev_leak       = 16'hffff;
    env.fw.chan_threshold = 24;
    env.fw.chan_leak      = 16'hffff;
  endfunction

  task body();
    int        kind_third;
    int        per_group[2];
    int        counts[8];
    int        alerts[5];
    int        kills[5];
    int        lost;
    int        total[8];
    int        total_kills;
    int        lost_before;
    int        lost_after;
    int        passes;
    int        after_kill;
    int        third_count;
    int        suspects;
    int        mismatches;
    int        threshold;
    int        crossings;
    bit [31:0] state;
    bit [31:0] status;
    bit [31:0] mark;

    env.fw.boot();
    make_group_pool(0, 48);
    prefill();
    start_watch();
    watch_all_kills();

    take_two_marks();
    clear_log_and_irq();
    read_counter(SF_REG_CHAN_UE0 + 4 * marked_chan, suspects);

    do dev_third = int'($urandom % 10); while (dev_third == dev_first || dev_third == dev_second);
    kind_third = random_kind();
    env.device_fault(0, marked_chan, dev_third, kind_third, random_pattern());
    sf_tb_report::info($sformatf("channel %0d device %0d fails (%s) with both marks in use", marked_chan, dev_third,
                                 kind_names[kind_third]));

    // Passes over the pool until two passes after a kill, popping the log in between
    foreach (total[i]) total[i] = 0;
    total_kills = 0;
    env.fw.read(SF_REG_LOG_STATUS, status);
    lost_before = int'(status[31:16]);
    after_kill  = -1;
    passes      = 0;
    while (passes < 12 && after_kill < 2) begin
      for (int i = 0; i < pool.size(); i += 12) begin
        read_one_by_one(i, 12, "third device");
        read_log(counts, alerts, kills, lost);
        foreach (total[t]) total[t] += counts[t];
        total_kills += kills[marked_chan];
      end
      read_chan_state(state);
      if (after_kill >= 0 || state[2 * marked_chan +: 2] != 2'(CH_HEALTHY)) after_kill++;
      passes++;
    end
    lost_after = lost;

    read_dev_ce(0, marked_chan, dev_third, third_count);
    read_counter(SF_REG_MISMATCH, mismatches);
    read_mark(0, marked_chan, mark);
    env.fw.read(SF_REG_IRQ_STATUS, status);
    sf_tb_report::info($sformatf("third device: %0d passes of %0d lines, CHAN_STATE %03h, DEV_CE %0d, MARK %04h, IRQ_STATUS %03h, MISMATCH %0d",
                                 passes, pool.size(), state, third_count, mark, status, mismatches));
    sf_tb_report::info($sformatf("third device log: %0d CE, %0d UE, %0d mismatch, %0d mark, %0d kill (channel %0d: %0d), %0d lost",
                                 total[ERR_CE], total[ERR_UE], total[ERR_MISMATCH], total[ERR_MARK],
                                 total[ERR_CHAN_KILL], marked_chan, total_kills, lost_after - lost_before));

    // Every read OKAY and the third device charged while the channel served
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
    if (third_count == 0) sf_tb_report::error($sformatf("DEV_CE of third device %0d did not count", dev_third));
    if (mark[12:0] != two_marks())
      sf_tb_report::error($sformatf("MARK of channel %0d changed to %04h", marked_chan, mark));

    // Each threshold crossing of the third device charges the channel bucket once. The suspect
    // lines of the second device were rebuilt and named it, so they charged its bucket and not the
    // channel's (interface specification, Decode rules). Reads are one at a time and no leak falls
    // in the test, so the kill must come with exactly the crossing that fills the bucket.
    threshold = env.fw.dev_threshold;
    crossings = third_count / threshold;
    if (state[2 * marked_chan +: 2] == 2'(CH_KILLED)) begin
      if (third_count != threshold * env.fw.chan_threshold)
        sf_tb_report::error($sformatf("channel %0d killed after %0d lines of device %0d, %0d expected (%0d suspect lines, thresholds %0d and %0d)",
                                      marked_chan, third_count, dev_third, threshold * env.fw.chan_threshold,
                                      suspects, threshold, env.fw.chan_threshold));
      if (!status[SF_REG_IRQ_STATUS_CHAN_KILL_LSB]) sf_tb_report::error("IRQ_STATUS.CHAN_KILL not set by the kill");
      if (lost_after == lost_before && total_kills != 1)
        sf_tb_report::error($sformatf("%0d ERR_CHAN_KILL entries for channel %0d", total_kills, marked_chan));
    end else if (crossings >= env.fw.chan_threshold) begin
      sf_tb_report::error($sformatf("channel %0d still in state %0d after %0d threshold crossings of device %0d and %0d suspect lines, RAS_CHAN threshold %0d",
                                    marked_chan, state[2 * marked_chan +: 2], crossings, dev_third, suspects,
                                    env.fw.chan_threshold));
    end
    if (lost_after == lost_before && total[ERR_CE] != third_count)
      sf_tb_report::error($sformatf("%0d ERR_CE entries for %0d corrected lines", total[ERR_CE], third_count));
    for (int c = 0; c < 5; c++)
      if (c != marked_chan && state[2 * c +: 2] != 2'(CH_HEALTHY))
        sf_tb_report::error($sformatf("channel %0d left service (CHAN_STATE %03h)", c, state));
  endtask
endclass

class test_dead_plus_device extends sf_ras_test_base;
  function new();
    super.new("test_dead_plus_device");
    watchdog = 900000;
  endfunction

  task body();
    int        dead;
    int        dev;
    int        per_group[2];
    int        count_before;
    int        count_after;
    bit [4:0]  expect_killed;

    env.fw.boot();
    make_pool(96);
    prefill();

    // Garbage first with the channel still in service, then the firmware kill
    dead = int'($urandom % 5);
    env.dead_channel(dead, 1);
    sf_tb_report::info($sformatf("channel %0d returns garbage", dead));
    read_pool("garbage channel in service", per_group);
    env.kill_channel(dead);
    sf_tb_report::info($sformatf("channel %0d killed by firmware", dead));

    write_pct = 25;
    for (int kind = 1; kind <= 5; kind++) begin
      for (int other = 0; other < 5; other++) begin
        if (other == dead) continue;
        dev = int'($urandom % 10);
        read_counter(SF_REG_CHAN_CE0 + 4 * other, count_before);
        env.device_fault(-1, other, dev, kind, random_pattern());
        sf_tb_report::info($sformatf("channel %0d device %0d fails (%s)", other, dev, kind_names[kind]));
        traffic(8);
        env.drain();
        read_pool($sformatf("dead channel %0d, channel %0d device %0d %s", dead, other, dev, kind_names[kind]),
                  per_group);
        read_counter(SF_REG_CHAN_CE0 + 4 * other, count_after);
        if (count_after == count_before)
          sf_tb_report::error($sformatf("CHAN_CE%0d did not count with device %0d failed (%s)", other, dev,
                                        kind_names[kind]));
        env.device_fault(-1, other, dev, 0, 0);
      end
    end

    expect_killed = '0;
    expect_killed[dead] = 1'b1;
    check_chan_states(expect_killed);
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
  endtask
endclass

class test_single_device_all extends sf_ras_test_base;
  function new();
    super.new("test_single_device_all");
    watchdog = 900000;
  endfunction

  task body();
    int        per_group[2];
    int        expected_dev[2][5][10];
    int        expected_chan[5];
    int        expected_lines;
    int        count;
    bit [31:0] mark;

    env.fw.boot();
    make_balanced_pool(8);
    prefill();
    foreach (expected_dev[g, c, d]) expected_dev[g][c][d] = 0;
    foreach (expected_chan[c]) expected_chan[c] = 0;
    expected_lines = 0;

    // Every line read has the failed device wrong in some codeword, so each read counts once
    for (int chan = 0; chan < 5; chan++) begin
      for (int dev = 0; dev < 10; dev++) begin
        for (int kind = 1; kind <= 5; kind++) begin
          env.device_fault(-1, chan, dev, kind, random_pattern());
          read_pool($sformatf("channel %0d device %0d %s", chan, dev, kind_names[kind]), per_group);
          env.device_fault(-1, chan, dev, 0, 0);

          expected_chan[chan] += per_group[0] + per_group[1];
          expected_lines      += per_group[0] + per_group[1];
          for (int g = 0; g < 2; g++) begin
            expected_dev[g][chan][dev] += per_group[g];
            read_dev_ce(g, chan, dev, count);
            if (count != expected_dev[g][chan][dev])
              sf_tb_report::error($sformatf("DEV_CE of group %0d channel %0d device %0d is %0d after %s, expected %0d",
                                            g, chan, dev, count, kind_names[kind], expected_dev[g][chan][dev]));
          end
          read_counter(SF_REG_CHAN_CE0 + 4 * chan, count);
          if (count != expected_chan[chan])
            sf_tb_report::error($sformatf("CHAN_CE%0d is %0d after device %0d %s, expected %0d", chan, count, dev,
                                          kind_names[kind], expected_chan[chan]));
        end
      end

      // Other channels, line counts, suspects and marks at the end of each channel
      for (int c = 0; c < 5; c++) begin
        read_counter(SF_REG_CHAN_CE0 + 4 * c, count);
        if (count != expected_chan[c])
          sf_tb_report::error($sformatf("CHAN_CE%0d is %0d, expected %0d", c, count, expected_chan[c]));
        read_counter(SF_REG_CHAN_UE0 + 4 * c, count);
        if (count != 0) sf_tb_report::error($sformatf("CHAN_UE%0d is %0d with single-device faults", c, count));
        for (int g = 0; g < 2; g++) begin
          read_mark(g, c, mark);
          if (mark[12:0] != 0) sf_tb_report::error($sformatf("MARK of group %0d channel %0d reads %04h", g, c, mark));
        end
      end
      read_counter(SF_REG_LINE_CE, count);
      if (count != expected_lines)
        sf_tb_report::error($sformatf("LINE_CE is %0d, expected %0d", count, expected_lines));
      read_counter(SF_REG_LINE_UE, count);
      if (count != 0) sf_tb_report::error($sformatf("LINE_UE is %0d with single-device faults", count));
      sf_tb_report::info($sformatf("channel %0d: 50 device faults, %0d lines corrected", chan, expected_chan[chan]));
    end
    check_chan_states(5'b00000);
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
  endtask
endclass

// A device bucket charged in nearly every cycle, first at RAS_DEV.LEAK 1 and then at a period
// above the sweep. The bucket's leak cycles have a phase the testbench cannot see, so the stream
// is modelled at every phase, and it is long enough that a charge meets a leak at each of them.
class test_leak_meets_stream extends sf_ras_test_base;
  localparam int Visit     = 41;
  localparam int Threshold = 600;
  localparam int Lines     = 1024;
  localparam int Passes    = 3;

  // Lines already in the five decode stages when a mark is taken still charge. The interface
  // specification does not bound that lag, so we allow the stripes of six cycles after it.
  localparam int MarkLag   = 6;

  // The shortest period and one above a sweep
  int     periods[2] = '{1, 80};
  int     chan;
  int     dev;
  longint arrival[2][5][$];
  longint stripe[2][$];
  bit     recording;

  function new();
    super.new("test_leak_meets_stream");
    watchdog = 200000;
  endfunction

  function void configure();
    env.fw.dev_threshold = Threshold;
    env.fw.dev_leak      = periods[0];
    env.fw.auto_mark     = 1;
  endfunction

  // Read bursts of every channel, one line of the group each
  task record();
    for (int g = 0; g < 2; g++) for (int c = 0; c < 5; c++) arrival[g][c].delete();
    recording = 1;
    fork
      while (recording) begin
        @(posedge env.sys.clk);
        for (int g = 0; g < 2; g++)
          for (int c = 0; c < 5; c++) if (env.phy_vif[c].rddata_valid[g]) arrival[g][c].push_back(env.now());
      end
    join_none
  endtask

  // A stripe leaves alignment when its last channel has delivered, and its decode event follows
  // at a fixed latency, which the leak phase absorbs
  function void stripes();
    int count;
    for (int g = 0; g < 2; g++) begin
      stripe[g].delete();
      count = arrival[g][0].size();
      for (int c = 1; c < 5; c++)
        if (arrival[g][c].size() != count)
          sf_tb_report::error($sformatf("group %0d: channel %0d delivered %0d bursts, channel 0 %0d", g, c,
                                        arrival[g][c].size(), count));
      for (int k = 0; k < count; k++) begin
        longint last;
        last = arrival[g][0][k];
        for (int c = 1; c < 5; c++) if (arrival[g][c].size() > k && arrival[g][c][k] > last) last = arrival[g][c][k];
        stripe[g].push_back(last);
      end
    end
  endfunction

  // Bucket of one group from the interface rules: one up per charge, one down in each leak cycle
  // unless the count is zero or a charge meets the leak. A LEAK below 41 leaks once every
  // LEAK x ceil(41 / LEAK) cycles. Gives the number of the charge that reaches the threshold (0 when none does) and the
  // leaks met by a charge before it.
  function void model(int g, int period, int phase, output int mark_at, output int met);
    int count;
    int next;
    count   = 0;
    next    = 0;
    mark_at = 0;
    met     = 0;
    if (stripe[g].size() == 0) return;
    for (longint t = stripe[g][0]; t <= stripe[g][$]; t++) begin
      bit charge;
      bit leak;
      charge = next < stripe[g].size() && stripe[g][next] == t;
      leak   = int'(t % period) == phase;
      if (charge) begin
        next++;
        count++;
        if (leak) met++;
        if (count == Threshold) begin
          mark_at = next;
          return;
        end
      end else if (leak && count > 0) count--;
    end
  endfunction

  // Stripes that left alignment up to a cycle
  function int stripes_until(int g, longint t);
    int count;
    count = 0;
    foreach (stripe[g][k]) if (stripe[g][k] <= t) count++;
    return count;
  endfunction

  // Passes of sequential reads at one leak period with the bucket empty, and the mark they take.
  // Sequential lines alternate groups and walk the bank groups of one row, so each group decodes
  // a line in nearly every cycle.
  task stream(int leak);
    int        period;
    int        start_count[2];
    int        end_count[2];
    int        mark_first[2];
    int        mark_last[2];
    int        met_fewest[2];
    bit        every_phase[2];
    bit [31:0] mark[2];
    bit [31:0] status;
    sf_axi_txn reads[$];
    int        bad;
    int        allowed;

    period = leak * ((Visit + leak - 1) / leak);
    env.fw.write(SF_REG_RAS_DEV, sf_firmware::field(Threshold, 0) | sf_firmware::field(leak, 16));
    clear_log_and_irq();
    for (int g = 0; g < 2; g++) read_dev_ce(g, chan, dev, start_count[g]);

    depth = 120;
    record();
    for (int pass = 0; pass < Passes; pass++) begin
      foreach (pool[i]) begin
        while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
        reads.push_back(env.read_line(i % 4, pool[i], 8'(i % 4)));
      end
    end
    env.drain();
    env.fw.wait_idle();
    recording = 0;
    env.wait_cycles(2);
    bad = 0;
    foreach (reads[i]) if (reads[i].resp != 2'b00) bad++;
    if (bad != 0) sf_tb_report::error($sformatf("LEAK %0d: %0d of %0d reads not OKAY", leak, bad, reads.size()));

    stripes();
    for (int g = 0; g < 2; g++) begin
      mark_first[g]  = 0;
      mark_last[g]   = 0;
      met_fewest[g]  = -1;
      every_phase[g] = 1;
      for (int phase = 0; phase < period; phase++) begin
        int mark_at;
        int met;
        model(g, period, phase, mark_at, met);
        if (mark_at == 0) every_phase[g] = 0;
        else begin
          if (mark_first[g] == 0 || mark_at < mark_first[g]) mark_first[g] = mark_at;
          if (mark_at > mark_last[g]) mark_last[g] = mark_at;
        end
        if (met_fewest[g] < 0 || met < met_fewest[g]) met_fewest[g] = met;
      end
      read_dev_ce(g, chan, dev, end_count[g]);
      read_mark(g, chan, mark[g]);
      $display("LEAK %0d, group %0d: %0d lines in %0d cycles, the threshold reached at charge %0d to %0d over the %0d leak phases, at least %0d leaks met by a charge before it, DEV_CE up by %0d, MARK %04h",
               leak, g, stripe[g].size(), stripe[g].size() > 0 ? stripe[g][$] - stripe[g][0] + 1 : 0, mark_first[g],
               mark_last[g], period, met_fewest[g], end_count[g] - start_count[g], mark[g]);

      if (met_fewest[g] < 1)
        sf_tb_report::error($sformatf("LEAK %0d, group %0d: the stream left a leak phase that no charge meets", leak, g));
      if (!every_phase[g]) begin
        sf_tb_report::error($sformatf("LEAK %0d, group %0d: the stream does not reach the threshold at every leak phase",
                                      leak, g));
        continue;
      end

      // The mark comes with the charge that reaches the threshold, and later lines charge nothing
      allowed = stripes_until(g, stripe[g][mark_last[g] - 1] + MarkLag);
      if (!mark[g][4] || mark[g][3:0] != 4'(dev))
        sf_tb_report::error($sformatf("LEAK %0d, group %0d: MARK of channel %0d reads %04h, mark 0 on device %0d expected",
                                      leak, g, chan, mark[g], dev));
      if (mark[g][12]) sf_tb_report::error($sformatf("LEAK %0d, group %0d: second mark taken (MARK %04h)", leak, g, mark[g]));
      if (end_count[g] - start_count[g] < mark_first[g])
        sf_tb_report::error($sformatf("LEAK %0d, group %0d: DEV_CE up by %0d, the bucket cannot reach %0d before charge %0d",
                                      leak, g, end_count[g] - start_count[g], Threshold, mark_first[g]));
      if (end_count[g] - start_count[g] > allowed)
        sf_tb_report::error($sformatf("LEAK %0d, group %0d: DEV_CE up by %0d, the mark is due by charge %0d and only %0d lines follow within %0d cycles",
                                      leak, g, end_count[g] - start_count[g], mark_last[g], allowed - mark_last[g],
                                      MarkLag));
      if (mark[g][4]) env.ras.set_mark(g, 0, chan, dev);
    end
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_MARK_LSB])
      sf_tb_report::error($sformatf("LEAK %0d: IRQ_STATUS %03h, MARK expected", leak, status));
  endtask

  task body();
    bit [7:0] pattern;

    env.fw.boot();
    pool.delete();
    for (int i = 0; i < Lines; i++) pool.push_back(40'(i));
    prefill();
    env.fw.wait_idle();

    // A fixed XOR pattern corrects every codeword, so every line read charges the bucket
    chan    = int'($urandom % 5);
    dev     = int'($urandom % 10);
    pattern = random_pattern();
    env.device_fault(-1, chan, dev, 1, pattern);
    sf_tb_report::info($sformatf("channel %0d device %0d fails (XOR pattern %02h), THRESHOLD %0d", chan, dev, pattern,
                                 Threshold));

    foreach (periods[i]) begin
      // The bucket restarted from zero at the mark and leaks the few later charges away before
      // the marks are cleared
      if (i > 0) begin
        env.wait_cycles(Visit * (MarkLag + 4));
        for (int g = 0; g < 2; g++) env.set_marks(g, 0, chan, 0, 0, 0);
      end
      stream(periods[i]);
    end
  endtask
endclass

function automatic sf_test_base sf_test_create_ras(string name);
  test_second_mark       second_mark;
  test_third_device      third_device;
  test_dead_plus_device  dead_plus_device;
  test_single_device_all single_device_all;
  test_leak_meets_stream leak_stream;
  case (name)
    "test_second_mark":       begin second_mark = new(); return second_mark; end
    "test_third_device":      begin third_device = new(); return third_device; end
    "test_dead_plus_device":  begin dead_plus_device = new(); return dead_plus_device; end
    "test_single_device_all": begin single_device_all = new(); return single_device_all; end
    "test_leak_meets_stream": begin leak_stream = new(); return leak_stream; end
    default: return null;
  endcase
endfunction
