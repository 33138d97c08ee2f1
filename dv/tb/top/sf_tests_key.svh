// Address key against bursts of other lines, and the second mark of a rebuilt channel

virtual class sf_key_test_base extends sf_ras_test_base;
  bit [2047:0] written[bit [39:0]];

  function new(string name);
    super.new(name);
  endfunction

  local function void add_line(bit group, dram_addr_t addr, int limit);
    bit [39:0] line;
    if (pool.size() >= limit) return;
    line = env.map.encode(group, addr);
    foreach (pool[i]) if (pool[i] == line) return;
    pool.push_back(line);
  endfunction

  // Clusters of neighbours per group: columns 0 and 1 of a row, and bank groups and banks that
  // differ in their lowest bit. The first cluster of each group sits at coordinate zero.
  function void make_neighbour_pool(int per_group);
    bit         line_group;
    dram_addr_t base;
    dram_addr_t near;
    pool.delete();
    for (int g = 0; g < 2; g++) begin
      int limit;
      limit = pool.size() + per_group;
      base  = '0;
      while (pool.size() < limit) begin
        add_line(1'(g), base, limit);
        near = base;
        near.col[0] ^= 1'b1;
        add_line(1'(g), near, limit);
        if (env.map.pop.bg_log2 != 0) begin
          near = base;
          near.bg[0] ^= 1'b1;
          add_line(1'(g), near, limit);
        end
        if (env.map.pop.bank_log2 != 0) begin
          near = base;
          near.bank[0] ^= 1'b1;
          add_line(1'(g), near, limit);
        end

        env.map.decode(env.map.random_line(), line_group, base);
        if ($urandom % 2) base.col = '0;
      end
    end
  endfunction

  task write_pool();
    written.delete();
    foreach (pool[i]) begin
      written[pool[i]] = env.random_line_data();
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      void'(env.write_line(i % 4, pool[i], random_id(), written[pool[i]]));
    end
    env.drain();
  endtask

  // Random pool reads over all ports; counts SLVERR and OKAY with wrong data
  task read_random(int count, output int flagged, output int wrong);
    sf_axi_txn reads[$];
    flagged = 0;
    wrong   = 0;
    for (int i = 0; i < count; i++) begin
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      reads.push_back(env.read_line(i % 4, pool[$urandom % pool.size()], random_id()));
    end
    env.drain();
    foreach (reads[i]) begin
      if (reads[i].resp == 2'b10) flagged++;
      else if (reads[i].resp != 2'b00 || reads[i].rline != written[reads[i].line]) wrong++;
    end
  endtask

  function void misdirected_reads(int chan, output int near, output int far);
    near = 0;
    far  = 0;
    for (int g = 0; g < 2; g++) begin
      near += env.phy[chan].dimm[g].near_reads;
      far  += env.phy[chan].dimm[g].far_reads;
    end
  endfunction
endclass

// A channel in service returns the bursts of other written lines, and nothing else fails
class test_dead_channel_other_line extends sf_key_test_base;
  function new();
    super.new("test_dead_channel_other_line");
    watchdog = 2000000;
  endfunction

  task body();
    int dead;
    int flagged;
    int wrong;
    int total_flagged;
    int total_wrong;
    int near;
    int far;

    env.fw.boot();
    make_neighbour_pool(48);
    write_pool();

    dead = int'($urandom % 5);
    env.dead_channel(dead, 6);
    total_flagged = 0;
    total_wrong   = 0;
    for (int batch = 0; batch < 24; batch++) begin
      read_random(100, flagged, wrong);
      total_flagged += flagged;
      total_wrong   += wrong;
    end
    misdirected_reads(dead, near, far);
    env.clear_faults();

    $display("channel %0d returned other lines' bursts (%0d of a neighbour, %0d of a line further away): %0d of 2400 reads SLVERR, %0d OKAY with wrong data",
             dead, near, far, total_flagged, total_wrong);
    if (near == 0) sf_tb_report::error("no read got the burst of a neighbouring line");
    if (total_flagged != 0 || total_wrong != 0)
      sf_tb_report::error($sformatf("dead channel %0d not corrected: %0d of 2400 reads SLVERR, %0d OKAY with wrong data",
                                    dead, total_flagged, total_wrong));
  endtask
endclass

// The same dead channel, and two unmarked devices failing in another channel
class test_beyond_design_other_line extends sf_key_test_base;
  function new();
    super.new("test_beyond_design_other_line");
    watchdog = 20000000;
  endfunction

  task body();
    int trials;
    int done;
    int dead;
    int bad;
    int dev[2];
    int flagged;
    int wrong;
    int total_flagged;
    int total_wrong;
    int near;
    int far;
    int total_near;
    int total_far;

    if (!$value$plusargs("TRIALS=%d", trials)) trials = 2400;
    env.fw.boot();
    make_neighbour_pool(48);
    write_pool();
    env.sb.list_misses = 1;

    total_flagged = 0;
    total_wrong   = 0;
    total_near    = 0;
    total_far     = 0;
    done          = 0;
    while (done < trials) begin
      dead = int'($urandom % 5);
      do bad = int'($urandom % 5); while (bad == dead);
      dev[0] = int'($urandom % 10);
      do dev[1] = int'($urandom % 10); while (dev[1] == dev[0]);
      env.dead_channel(dead, 6);
      for (int i = 0; i < 2; i++) env.device_fault(-1, bad, dev[i], 4, 8'h00);

      read_random((trials - done < 120) ? trials - done : 120, flagged, wrong);
      misdirected_reads(dead, near, far);
      if (wrong != 0)
        sf_tb_report::info($sformatf("%0d OKAY reads with wrong data: channel %0d returns other lines, channel %0d devices %0d and %0d random",
                                     wrong, dead, bad, dev[0], dev[1]));
      total_flagged += flagged;
      total_wrong   += wrong;
      total_near    += near;
      total_far     += far;
      done += (trials - done < 120) ? trials - done : 120;
      env.clear_faults();
      for (int g = 0; g < 2; g++) begin
        env.phy[dead].dimm[g].near_reads = 0;
        env.phy[dead].dimm[g].far_reads  = 0;
      end
    end
    env.sb.list_misses = 0;

    $display("beyond design, dead channel returning other lines (%0d of a neighbour, %0d further away): %0d of %0d trials flagged uncorrectable (%0.3f%%, target 99.9%%), %0d OKAY with wrong data",
             total_near, total_far, total_flagged, done, 100.0 * real'(total_flagged) / real'(done), total_wrong);
    if (real'(total_flagged) < 0.999 * real'(done))
      sf_tb_report::error($sformatf("only %0d of %0d trials flagged uncorrectable", total_flagged, done));
    if (total_wrong != 0)
      sf_tb_report::error($sformatf("%0d of %0d trials returned OKAY with wrong data", total_wrong, done));
  endtask
endclass

// Firmware marks device 2 of group 0 rank 0 channel 1, then devices 2 and 6 both fail. Every
// line makes channel 1 suspect, and its rebuild names device 6, so device 6 takes the second
// mark and the channel bucket is not charged.
class test_second_mark_rebuilt extends sf_key_test_base;
  bit reset_thresholds;

  function new(string name = "test_second_mark_rebuilt");
    super.new(name);
    watchdog = 1000000;
  endfunction

  function void configure();
    env.fw.auto_mark = 1;
    env.fw.auto_kill = 1;
    env.fw.dev_leak  = 16'hffff;
    env.fw.chan_leak = 16'hffff;
    if (!reset_thresholds) begin
      env.fw.dev_threshold  = 3;
      env.fw.chan_threshold = 3;
    end
  endfunction

  task body();
    bit         line_group;
    dram_addr_t addr;
    bit [39:0]  line;
    int         threshold;
    int         reads;
    int         count;
    int         ue_before;
    int         ue_after;
    int         probe[2];
    int         killed_at;
    bit [31:0]  mark;
    bit [31:0]  state;
    bit [31:0]  expect_mark;

    env.fw.boot();
    pool.delete();
    while (pool.size() < 32) begin
      line = env.map.random_line();
      env.map.decode(line, line_group, addr);
      if (line_group == 0 && addr.rank == 0) pool.push_back(line);
    end
    prefill();
    start_watch();
    watch_all_kills();

    marked_chan = 1;
    env.set_marks(0, 0, 1, 1, 2, 0);
    clear_log_and_irq();
    read_counter(SF_REG_CHAN_UE0 + 4, ue_before);
    env.device_fault(0, 1, 2, 4, 8'h00);
    env.device_fault(0, 1, 6, 4, 8'h00);

    // Device 6 charged once per line until it takes the second mark, then clean lines
    threshold = env.fw.dev_threshold;
    reads     = threshold + 3;
    for (int i = 0; i < reads; i++) begin
      read_one_by_one(i, 1, "devices 2 and 6 failing");
      env.wait_cycles(20);
      read_dev_ce(0, 1, 6, count);
      read_mark(0, 1, mark);
      read_chan_state(state);
      expect_mark = (i + 1 >= threshold) ? 32'h1612 : 32'h0012;
      if (count != ((i + 1 < threshold) ? i + 1 : threshold))
        sf_tb_report::error($sformatf("after line %0d DEV_CE of channel 1 device 6 reads %0d", i + 1, count));
      if (mark[12:0] != expect_mark[12:0])
        sf_tb_report::error($sformatf("after line %0d MARK of group 0 channel 1 reads %04h, %04h expected", i + 1,
                                      mark, expect_mark));
      if (state[3:2] != 2'(CH_HEALTHY)) begin
        sf_tb_report::error($sformatf("after line %0d channel 1 left service (CHAN_STATE %03h)", i + 1, state));
        break;
      end
      if (i + 1 == threshold) env.ras.set_mark(0, 0, 1, 6);
    end
    read_counter(SF_REG_CHAN_UE0 + 4, ue_after);
    if (ue_after - ue_before != threshold)
      sf_tb_report::error($sformatf("CHAN_UE1 counted %0d suspect lines, %0d expected", ue_after - ue_before, threshold));
    sf_tb_report::info($sformatf("second mark: DEV_CE %0d, MARK %04h, CHAN_STATE %03h, CHAN_UE1 +%0d", count, mark,
                                 state, ue_after - ue_before));
    if (state[3:2] != 2'(CH_HEALTHY)) return;

    // Bucket level: with both marks in use, two more failing devices make each line suspect,
    // and each suspect line charges the channel bucket once, so the kill must come with line
    // RAS_CHAN.THRESHOLD when the marks left the bucket empty.
    probe[0] = int'($urandom % 10);
    while (probe[0] == 2 || probe[0] == 6) probe[0] = int'($urandom % 10);
    do probe[1] = int'($urandom % 10); while (probe[1] == 2 || probe[1] == 6 || probe[1] == probe[0]);
    env.device_fault(0, 1, probe[0], 4, 8'h00);
    env.device_fault(0, 1, probe[1], 4, 8'h00);
    killed_at = -1;
    for (int i = 0; i < env.fw.chan_threshold && killed_at < 0; i++) begin
      read_one_by_one(reads + i, 1, "two more devices failing");
      env.wait_cycles(20);
      read_chan_state(state);
      if (state[3:2] == 2'(CH_KILLED)) killed_at = i + 1;
    end
    sf_tb_report::info($sformatf("devices %0d and %0d fail as well: channel 1 killed by suspect line %0d, RAS_CHAN threshold %0d",
                                 probe[0], probe[1], killed_at, env.fw.chan_threshold));
    if (killed_at < 0)
      sf_tb_report::error($sformatf("channel 1 still in service after %0d suspect lines", env.fw.chan_threshold));
    else if (killed_at != env.fw.chan_threshold)
      sf_tb_report::error($sformatf("channel 1 killed by suspect line %0d, so its bucket held %0d after the second mark, 0 expected",
                                    killed_at, env.fw.chan_threshold - killed_at));
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
  endtask
endclass

class test_second_mark_rebuilt_reset extends test_second_mark_rebuilt;
  function new();
    super.new("test_second_mark_rebuilt_reset");
    reset_thresholds = 1;
  endfunction
endclass

function automatic sf_test_base sf_test_create_key(string name);
  test_dead_channel_other_line   dead_other;
  test_beyond_design_other_line  beyond_other;
  test_second_mark_rebuilt       second_rebuilt;
  test_second_mark_rebuilt_reset second_rebuilt_reset;
  case (name)
    "test_dead_channel_other_line":   begin dead_other = new(); return dead_other; end
    "test_beyond_design_other_line":  begin beyond_other = new(); return beyond_other; end
    "test_second_mark_rebuilt":       begin second_rebuilt = new(); return second_rebuilt; end
    "test_second_mark_rebuilt_reset": begin second_rebuilt_reset = new(); return second_rebuilt_reset; end
    default: return null;
  endcase
endfunction
