// Host interface shapes and limits, reset points, marks and the error log

virtual class sf_host_test_base extends sf_ras_test_base;
  // Register counters before a phase
  int        line_ce_before;
  int        line_ue_before;
  int        mismatch_before;
  int        chan_ce_before[5];
  int        chan_ue_before[5];
  int        overflow_before;

  // Log entries a phase must leave, in event order
  sf_ref_log_t want[$];
  int          taken;

  function new(string name);
    super.new(name);
  endfunction

  function bit line_group(bit [39:0] line);
    bit         group;
    dram_addr_t addr;
    env.map.decode(line, group, addr);
    return group;
  endfunction

  function dram_addr_t line_addr(bit [39:0] line);
    bit         group;
    dram_addr_t addr;
    env.map.decode(line, group, addr);
    return addr;
  endfunction

  // Lines of one group that no test traffic has touched
  function void fresh_lines(int group, int count, ref bit [39:0] lines[$]);
    bit [39:0] line;
    bit        used[bit [39:0]];
    foreach (lines[i]) used[lines[i]] = 1;
    foreach (pool[i]) used[pool[i]] = 1;
    while (count > 0) begin
      line = env.map.random_line();
      if (group >= 0 && int'(line_group(line)) != group) continue;
      if (used.exists(line) || env.sb.lines.exists(line)) continue;
      used[line] = 1;
      lines.push_back(line);
      count--;
    end
  endfunction

  // Counters and the model start a phase together
  task begin_counts();
    bit [31:0] value;
    read_counter(SF_REG_LINE_CE, line_ce_before);
    read_counter(SF_REG_LINE_UE, line_ue_before);
    read_counter(SF_REG_MISMATCH, mismatch_before);
    for (int c = 0; c < 5; c++) begin
      read_counter(SF_REG_CHAN_CE0 + 4 * c, chan_ce_before[c]);
      read_counter(SF_REG_CHAN_UE0 + 4 * c, chan_ue_before[c]);
    end
    env.fw.read(SF_REG_LOG_STATUS, value);
    overflow_before = int'(value[31:16]);
    env.ras.clear_counts();
    want.delete();
    taken = 0;
  endtask

  task check_counts(string phase);
    int value;
    int chan_ce[5];
    int chan_ue[5];
    int line_ce;
    int line_ue;
    read_counter(SF_REG_LINE_CE, line_ce);
    read_counter(SF_REG_LINE_UE, line_ue);
    if (line_ce - line_ce_before != env.ras.line_ce)
      sf_tb_report::error($sformatf("%s: LINE_CE rose by %0d, expected %0d", phase, line_ce - line_ce_before,
                                    env.ras.line_ce));
    if (line_ue - line_ue_before != env.ras.line_ue)
      sf_tb_report::error($sformatf("%s: LINE_UE rose by %0d, expected %0d", phase, line_ue - line_ue_before,
                                    env.ras.line_ue));
    read_counter(SF_REG_MISMATCH, value);
    if (value - mismatch_before != env.ras.unblamed_lines)
      sf_tb_report::error($sformatf("%s: MISMATCH rose by %0d, expected %0d", phase, value - mismatch_before,
                                    env.ras.unblamed_lines));
    for (int c = 0; c < 5; c++) begin
      read_counter(SF_REG_CHAN_CE0 + 4 * c, chan_ce[c]);
      read_counter(SF_REG_CHAN_UE0 + 4 * c, chan_ue[c]);
      if (chan_ce[c] - chan_ce_before[c] != env.ras.chan_ce[c])
        sf_tb_report::error($sformatf("%s: CHAN_CE%0d rose by %0d, expected %0d", phase, c,
                                      chan_ce[c] - chan_ce_before[c], env.ras.chan_ce[c]));
      if (chan_ue[c] - chan_ue_before[c] != env.ras.chan_ue[c])
        sf_tb_report::error($sformatf("%s: CHAN_UE%0d rose by %0d, expected %0d", phase, c,
                                      chan_ue[c] - chan_ue_before[c], env.ras.chan_ue[c]));
    end
    $display("%s: LINE_CE +%0d, LINE_UE +%0d, CHAN_CE +%0d/%0d/%0d/%0d/%0d, CHAN_UE +%0d/%0d/%0d/%0d/%0d", phase,
             line_ce - line_ce_before, line_ue - line_ue_before, chan_ce[0] - chan_ce_before[0],
             chan_ce[1] - chan_ce_before[1], chan_ce[2] - chan_ce_before[2], chan_ce[3] - chan_ce_before[3],
             chan_ce[4] - chan_ce_before[4], chan_ue[0] - chan_ue_before[0], chan_ue[1] - chan_ue_before[1],
             chan_ue[2] - chan_ue_before[2], chan_ue[3] - chan_ue_before[3], chan_ue[4] - chan_ue_before[4]);
  endtask

  // Decode entries the model logged since the last call join the expected list
  function void take_model_entries();
    while (taken < env.ras.log.size()) begin
      want.push_back(env.ras.log[taken]);
      taken++;
    end
  endfunction

  // An entry that is not a decode event; -1 leaves a field unchecked
  function void expect_entry(int kind, int group, int chan, int dev, int rank);
    sf_ref_log_t entry;
    entry.kind      = kind;
    entry.group     = group;
    entry.chan      = chan;
    entry.dev       = dev;
    entry.source    = -1;
    entry.addr      = '0;
    entry.addr.rank = RankWidth'(rank < 0 ? 0 : rank);
    want.push_back(entry);
  endfunction

  function string log_text(int kind, int group, int chan, int dev, int source, bit [31:0] addr);
    err_type_e kind_name;
    kind_name = err_type_e'(kind);
    return $sformatf("%s group %0d channel %0d device %0d source %0d address %08h", kind_name.name(), group, chan, dev,
                     source, addr);
  endfunction

  function bit is_line_entry(int kind);
    return kind == int'(ERR_CE) || kind == int'(ERR_UE) || kind == int'(ERR_MISMATCH);
  endfunction

  function bit entry_matches(sf_ref_log_t entry, bit [31:0] info, bit [31:0] addr);
    dram_addr_t seen;
    seen = dram_addr_t'(addr);
    if (int'(info[10:8]) != entry.kind) return 0;
    if (entry.chan >= 0 && int'(info[3:1]) != entry.chan) return 0;
    if (entry.dev >= 0 && int'(info[7:4]) != entry.dev) return 0;
    if (is_line_entry(entry.kind)) begin
      return int'(info[0]) == entry.group && int'(info[13:12]) == entry.source && addr == 32'(entry.addr);
    end
    if (entry.kind == int'(ERR_MARK)) return int'(info[0]) == entry.group && seen.rank == entry.addr.rank;
    return 1;
  endfunction

  // Pops the whole log and compares it in order with the expected list
  task check_log_order(string phase);
    bit        valid;
    bit [31:0] info;
    bit [31:0] addr;
    bit [31:0] status;
    int        entries;
    entries = 0;
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.log_pop(valid, info, addr);
      if (!valid) break;
      if (entries >= want.size()) begin
        sf_tb_report::error($sformatf("%s: log entry %0d %s not expected", phase, entries,
                                      log_text(info[10:8], info[0], info[3:1], info[7:4], info[13:12], addr)));
      end else if (!entry_matches(want[entries], info, addr)) begin
        sf_tb_report::error($sformatf("%s: log entry %0d is %s, expected %s", phase, entries,
                                      log_text(info[10:8], info[0], info[3:1], info[7:4], info[13:12], addr),
                                      log_text(want[entries].kind, want[entries].group, want[entries].chan,
                                               want[entries].dev, want[entries].source, 32'(want[entries].addr))));
      end
      entries++;
    end
    if (entries < want.size())
      sf_tb_report::error($sformatf("%s: %0d log entries, %0d expected; first missing %s", phase, entries, want.size(),
                                    log_text(want[entries].kind, want[entries].group, want[entries].chan,
                                             want[entries].dev, want[entries].source, 32'(want[entries].addr))));
    env.fw.read(SF_REG_LOG_STATUS, status);
    if (int'(status[31:16]) != overflow_before)
      sf_tb_report::error($sformatf("%s: LOG_STATUS.OVERFLOW went from %0d to %0d", phase, overflow_before,
                                    status[31:16]));
    $display("%s: %0d log entries in event order, %0d expected", phase, entries, want.size());
  endtask

  // IRQ_STATUS holds exactly the expected causes among those listed in mask, then is cleared
  task check_irq(string phase, bit [9:0] expected, bit [9:0] mask);
    bit [31:0] status;
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if ((status[9:0] & mask) != (expected & mask))
      sf_tb_report::error($sformatf("%s: IRQ_STATUS %03h, expected %03h in the bits %03h", phase, status[9:0],
                                    expected, mask));
    env.fw.write(SF_REG_IRQ_STATUS, '1);
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (status[9:0] != 0) sf_tb_report::error($sformatf("%s: IRQ_STATUS %03h after writing ones", phase, status[9:0]));
  endtask

  function bit [9:0] irq_bit(int lsb);
    return 10'(1) << lsb;
  endfunction

  task read_alone(int port, bit [39:0] line, bit [7:0] id, output sf_axi_txn read);
    read = env.read_line(port, line, id);
    env.wait_done(read, 20000);
    env.wait_cycles(16);
  endtask
endclass

// ---------------------------------------------------------------------------
// Reads of never-written lines
// ---------------------------------------------------------------------------

class test_never_written extends sf_host_test_base;
  function new();
    super.new("test_never_written");
    watchdog = 200000;
  endfunction

  task body();
    bit [39:0] blank[$];
    sf_axi_txn read;
    sf_axi_txn reads[$];
    sf_axi_txn write;
    int        slverr;
    int        okay;

    env.fw.boot();
    make_balanced_pool(16);
    prefill();
    fresh_lines(-1, 24, blank);
    clear_log_and_irq();
    begin_counts();
    env.sb.account_host = 1;

    // One at a time, so log order is read order
    for (int i = 0; i < 8; i++) begin
      read_alone(i % 4, blank[i], 8'(i), read);
      take_model_entries();
      if (read.resp != 2'b10 || read.beat_resp.size() != 2 || read.beat_resp[0] != 2'b10 || read.beat_resp[1] != 2'b10)
        sf_tb_report::error($sformatf("never-written line %0h: %0d beats, responses %p", read.line,
                                      read.beat_resp.size(), read.beat_resp));
    end
    check_log_order("never written, one at a time");
    check_counts("never written, one at a time");
    check_irq("never written, one at a time", irq_bit(SF_REG_IRQ_STATUS_UE_LSB),
              irq_bit(SF_REG_IRQ_STATUS_UE_LSB) | irq_bit(SF_REG_IRQ_STATUS_CE_LSB) |
              irq_bit(SF_REG_IRQ_STATUS_CHAN_KILL_LSB) | irq_bit(SF_REG_IRQ_STATUS_LOG_OVERFLOW_LSB));

    // Among written lines on shared IDs, so the error responses keep their place per ID
    begin_counts();
    for (int i = 8; i < 24; i++) begin
      reads.push_back(env.read_line(i % 4, blank[i], 8'(i % 2)));
      reads.push_back(env.read_line(i % 4, pool[i % pool.size()], 8'(i % 2)));
      reads.push_back(env.read_line((i + 1) % 4, pool[(i + 7) % pool.size()], 8'(i % 2)));
    end
    env.drain();
    env.wait_cycles(32);
    slverr = 0;
    okay   = 0;
    foreach (reads[i]) begin
      if (reads[i].resp == 2'b10) slverr++;
      if (reads[i].resp == 2'b00) okay++;
    end
    $display("never written among written lines: %0d SLVERR, %0d OKAY of %0d reads (16 never written)", slverr, okay,
             reads.size());
    if (slverr != 16 || okay != reads.size() - 16)
      sf_tb_report::error($sformatf("%0d SLVERR and %0d OKAY, expected 16 and %0d", slverr, okay, reads.size() - 16));
    check_counts("never written among written lines");
    check_log_set("never written among written lines");

    // A line written once reads back
    env.sb.account_host = 0;
    for (int i = 0; i < 4; i++) begin
      write = env.write_line(i, blank[i], 8'h40, env.random_line_data());
      env.wait_done(write, 20000);
      read_alone(i, blank[i], 8'h41, read);
      if (read.resp != 2'b00) sf_tb_report::error($sformatf("line %0h written after its UE read reads SLVERR", blank[i]));
    end
    clear_log_and_irq();
  endtask

  // With several ports returning at once only the set of entries is fixed
  task check_log_set(string phase);
    bit        valid;
    bit [31:0] info;
    bit [31:0] addr;
    int        entries;
    bit        found;
    take_model_entries();
    entries = 0;
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.log_pop(valid, info, addr);
      if (!valid) break;
      entries++;
      found = 0;
      foreach (want[k]) begin
        if (entry_matches(want[k], info, addr)) begin
          want.delete(k);
          found = 1;
          break;
        end
      end
      if (!found)
        sf_tb_report::error($sformatf("%s: log entry %s not expected", phase,
                                      log_text(info[10:8], info[0], info[3:1], info[7:4], info[13:12], addr)));
    end
    if (want.size() != 0) sf_tb_report::error($sformatf("%s: %0d expected log entries missing", phase, want.size()));
    $display("%s: %0d log entries, all expected", phase, entries);
  endtask
endclass

// ---------------------------------------------------------------------------
// Transfer shapes, DECERR and exclusive accesses
// ---------------------------------------------------------------------------

class test_axi_shapes extends sf_host_test_base;
  // Shapes: len, size, burst, address offset, strobe kind (0 full, 1 byte off on beat 0,
  // 2 byte off on the last beat, 3 a beat with no strobe)
  int shapes[$][5];

  function new();
    super.new("test_axi_shapes");
    watchdog = 400000;
  endfunction

  function void add_shape(int len, int size, int burst, int offset, int strobe);
    int shape[5];
    shape = '{len, size, burst, offset, strobe};
    shapes.push_back(shape);
  endfunction

  function void make_shapes();
    int lens[6] = '{0, 2, 3, 7, 15, 255};
    int offsets[4] = '{8'h80, 8'h40, 8'h04, 8'h01};
    foreach (lens[i]) add_shape(lens[i], 7, 1, 0, 0);
    add_shape(3, 7, 2, 0, 0);
    for (int s = 0; s < 7; s++) add_shape(1, s, 1, 0, 0);
    add_shape(1, 7, 0, 0, 0);
    add_shape(1, 7, 3, 0, 0);
    foreach (offsets[i]) add_shape(1, 7, 1, offsets[i], 0);
    add_shape(1, 7, 2, 8'h80, 0);
    add_shape(1, 7, 2, 8'h10, 0);
    for (int k = 1; k <= 3; k++) add_shape(1, 7, 1, 0, k);
  endfunction

  function sf_axi_txn shaped(bit write, bit [39:0] line, bit [7:0] id, int index);
    sf_axi_txn   t;
    bit [2047:0] data;
    bit [127:0]  strobe;
    int          len;
    int          size;
    int          burst;
    int          offset;
    int          kind;
    len    = shapes[index][0];
    size   = shapes[index][1];
    burst  = shapes[index][2];
    offset = shapes[index][3];
    kind   = shapes[index][4];
    data   = env.random_line_data();
    t      = sf_axi_txn::line_txn(write, line, id, data);
    t.len   = 8'(len);
    t.size  = 3'(size);
    t.burst = 2'(burst);
    t.lock  = 0;
    t.addr  = {line, 8'h00} + 48'(offset);
    t.wdata.delete();
    t.wstrb.delete();
    if (write) begin
      for (int b = 0; b < t.beats(); b++) begin
        strobe = '1;
        if (kind == 1 && b == 0) strobe[$urandom % 128] = 1'b0;
        if (kind == 2 && b == t.beats() - 1) strobe[$urandom % 128] = 1'b0;
        if (kind == 3 && b == t.beats() - 1) strobe = '0;
        t.wdata.push_back(b[0] ? data[2047:1024] : data[1023:0]);
        t.wstrb.push_back(strobe);
      end
    end
    return t;
  endfunction

  function sf_axi_txn out_of_range(bit write, bit [7:0] id, int index);
    sf_axi_txn t;
    bit [39:0] line;
    line = env.map.random_out_of_range();
    if (index < 0) return sf_axi_txn::line_txn(write, line, id, write ? env.random_line_data() : '0);
    t = shaped(write, line, id, index);
    return t;
  endfunction

  // Every rejected shape on every port, reads and writes, then DECERR
  task send_rejected(int rounds);
    for (int r = 0; r < rounds; r++) begin
      foreach (shapes[i]) begin
        for (int p = 0; p < 4; p++) begin
          bit write;
          write = ($urandom % 2) == 1;
          if (shapes[i][4] != 0) write = 1;
          while (env.agent[p].pending() > 16) env.wait_cycles(1);
          env.agent[p].queue(shaped(write, pool[$urandom % pool.size()], 8'($urandom % 4), i));
        end
      end
      for (int p = 0; p < 4; p++) begin
        env.agent[p].queue(out_of_range(0, 8'($urandom % 4), -1));
        env.agent[p].queue(out_of_range(1, 8'($urandom % 4), -1));
        env.agent[p].queue(out_of_range(1, 8'($urandom % 4), int'($urandom % shapes.size())));
      end
    end
  endtask

  task body();
    int        shape_before;
    int        range_before;
    sf_axi_txn write;
    sf_axi_txn read;

    env.fw.boot();
    make_shapes();
    make_pool(32);
    prefill();
    env.fw.wait_idle();

    // Rejected transfers alone: no column command may reach the DIMMs
    set_backpressure(70, 2);
    shape_before = env.sb.shape_errors;
    range_before = env.sb.range_errors;
    env.ap_clear();
    send_rejected(2);
    env.drain();
    env.wait_cycles(200);
    $display("rejected transfers alone: %0d shape errors and %0d DECERR answered, %0d column commands on the PHY",
             env.sb.shape_errors - shape_before, env.sb.range_errors - range_before, env.col_cas);
    if (env.col_cas != 0)
      sf_tb_report::error($sformatf("%0d RD or WR reached the PHY for rejected transfers", env.col_cas));
    if (env.sb.shape_errors - shape_before != 2 * 4 * (shapes.size() + 1) ||
        env.sb.range_errors - range_before != 2 * 4 * 2)
      sf_tb_report::error("not every rejected transfer was answered with its error");

    // Mixed with legal traffic on shared IDs, with exclusive accesses and backpressure
    id_count    = 3;
    write_pct   = 40;
    illegal_pct = 0;
    fork
      traffic(150);
      send_rejected(2);
    join
    env.drain();

    // Legal exclusive accesses are done as normal ones and answered OKAY
    for (int p = 0; p < 4; p++) begin
      write = sf_axi_txn::line_txn(1, pool[p], 8'h20, env.random_line_data());
      write.lock = 1;
      env.agent[p].queue(write);
      env.wait_done(write, 20000);
      read = sf_axi_txn::line_txn(0, pool[p], 8'h21);
      read.lock = 1;
      env.agent[p].queue(read);
      env.wait_done(read, 20000);
      if (write.resp != 2'b00 || read.resp != 2'b00 || read.rline != write.data)
        sf_tb_report::error($sformatf("exclusive write and read on port %0d: responses %0d and %0d, data %s", p,
                                      write.resp, read.resp, read.rline == write.data ? "equal" : "different"));
    end

    // Memory holds the last legal write of every line
    write_pct = 0;
    read_back("after rejected writes");
    $display("shapes: %0d rejected shapes on 4 ports, %0d shape errors and %0d DECERR answered in total",
             shapes.size(), env.sb.shape_errors, env.sb.range_errors);
  endtask
endclass

// ---------------------------------------------------------------------------
// Outstanding limits with R and B held back
// ---------------------------------------------------------------------------

class test_outstanding extends sf_host_test_base;
  function new();
    super.new("test_outstanding");
    watchdog = 300000;
  endfunction

  task body();
    sf_axi_txn reads[4][$];
    sf_axi_txn writes[4][$];
    sf_axi_txn extra_read[4];
    sf_axi_txn extra_write[4];
    longint    first_r[4];
    longint    first_b[4];

    env.fw.boot();
    make_pool(128);
    prefill();

    foreach (env.agent[p]) begin
      env.agent[p].keep_limits = 0;
      env.agent[p].rready_pct  = 0;
      env.agent[p].bready_pct  = 0;
      env.agent[p].gap_max     = 0;
    end
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < PortReadDepth + 4; i++)
        reads[p].push_back(env.read_line(p, pool[(i + 32 * p) % pool.size()], 8'(i % 8)));
      for (int i = 0; i < PortWriteDepth + 4; i++)
        writes[p].push_back(env.write_line(p, pool[(3 * i + p) % pool.size()], 8'(i % 8), env.random_line_data()));
      extra_read[p]  = reads[p][PortReadDepth];
      extra_write[p] = writes[p][PortWriteDepth];
    end
    env.wait_cycles(4000);

    for (int p = 0; p < 4; p++) begin
      $display("port %0d with R and B held: %0d reads and %0d writes outstanding", p, env.agent[p].reads_open,
               env.agent[p].writes_open);
      if (env.agent[p].reads_open != PortReadDepth || env.agent[p].writes_open != PortWriteDepth)
        sf_tb_report::error($sformatf("port %0d holds %0d reads and %0d writes, %0d and %0d expected", p,
                                      env.agent[p].reads_open, env.agent[p].writes_open, PortReadDepth,
                                      PortWriteDepth));
      if (extra_read[p].accept_time >= 0 || extra_write[p].accept_time >= 0)
        sf_tb_report::error($sformatf("port %0d accepted a request beyond its outstanding limit", p));
    end

    // Responses flow again; the next request goes in only after one has completed
    foreach (env.agent[p]) begin
      env.agent[p].rready_pct = 100;
      env.agent[p].bready_pct = 100;
    end
    env.drain();
    for (int p = 0; p < 4; p++) begin
      first_r[p] = -1;
      first_b[p] = -1;
      foreach (reads[p][i])
        if (i < PortReadDepth && (first_r[p] < 0 || reads[p][i].done_time < first_r[p])) first_r[p] = reads[p][i].done_time;
      foreach (writes[p][i])
        if (i < PortWriteDepth && (first_b[p] < 0 || writes[p][i].done_time < first_b[p]))
          first_b[p] = writes[p][i].done_time;
      $display("port %0d: read %0d accepted %0d cycles after the first read completed, write %0d %0d cycles after the first B",
               p, PortReadDepth + 1, extra_read[p].accept_time - first_r[p], PortWriteDepth + 1,
               extra_write[p].accept_time - first_b[p]);
      if (extra_read[p].accept_time <= first_r[p] || extra_write[p].accept_time <= first_b[p])
        sf_tb_report::error($sformatf("port %0d took a request over its limit before one completed", p));
      if (env.agent[p].max_reads_seen != PortReadDepth || env.agent[p].max_writes_seen != PortWriteDepth)
        sf_tb_report::error($sformatf("port %0d peaked at %0d reads and %0d writes outstanding", p,
                                      env.agent[p].max_reads_seen, env.agent[p].max_writes_seen));
    end
    foreach (env.agent[p]) env.agent[p].keep_limits = 1;
  endtask
endclass

// ---------------------------------------------------------------------------
// Two marked devices failing in one channel
// ---------------------------------------------------------------------------

class test_two_marks extends sf_host_test_base;
  function new();
    super.new("test_two_marks");
    watchdog = 400000;
  endfunction

  // XOR pattern, stuck at 0, stuck at 1 or one lane: the model repeats each exactly
  function int fixed_kind();
    int kinds[4] = '{1, 2, 3, 5};
    return kinds[$urandom % 4];
  endfunction

  task mark_channel(int chan, output int dev0, output int dev1);
    int kind0;
    int kind1;
    dev0  = int'($urandom % 10);
    dev1  = (dev0 + 1 + int'($urandom % 9)) % 10;
    kind0 = fixed_kind();
    kind1 = fixed_kind();
    for (int g = 0; g < 2; g++) env.set_marks(g, 0, chan, 2, dev0, dev1);
    env.device_fault(-1, chan, dev0, kind0, random_pattern());
    env.device_fault(-1, chan, dev1, kind1, random_pattern());
    sf_tb_report::info($sformatf("channel %0d marks devices %0d (%s) and %0d (%s), both failing", chan, dev0,
                                 kind_names[kind0], dev1, kind_names[kind1]));
  endtask

  task phase(string what, int chans[$], int devs[$]);
    int        ue_before;
    int        count;
    bit [31:0] info;
    begin_counts();
    ue_before = env.sb.reads_ue;
    write_pct = 30;
    id_count  = 4;
    set_backpressure(80, 2);
    traffic(120);
    env.drain();
    env.wait_cycles(64);
    check_counts(what);
    if (env.sb.reads_ue != ue_before)
      sf_tb_report::error($sformatf("%s: %0d reads returned SLVERR", what, env.sb.reads_ue - ue_before));
    if (env.ras.line_ce != 0 || env.ras.line_ue != 0)
      sf_tb_report::error($sformatf("%s: the model finds %0d CE and %0d UE lines", what, env.ras.line_ce,
                                    env.ras.line_ue));
    env.fw.read(SF_REG_LOG_INFO, info);
    if (info[31]) sf_tb_report::error($sformatf("%s: log entry %08h for corrections of marked devices", what, info));
    foreach (chans[i]) begin
      for (int g = 0; g < 2; g++) begin
        read_dev_ce(g, chans[i], devs[i], count);
        if (count != 0)
          sf_tb_report::error($sformatf("%s: marked device %0d of channel %0d group %0d charged, DEV_CE %0d", what,
                                        devs[i], chans[i], g, count));
      end
    end
    check_chan_states(5'b00000);
    check_irq(what, '0, irq_bit(SF_REG_IRQ_STATUS_UE_LSB) | irq_bit(SF_REG_IRQ_STATUS_CE_LSB) |
              irq_bit(SF_REG_IRQ_STATUS_MARK_LSB) | irq_bit(SF_REG_IRQ_STATUS_CHAN_KILL_LSB));
    $display("%s: %0d reads checked so far, none SLVERR", what, env.sb.reads_checked);
  endtask

  task body();
    int chans[$];
    int devs[$];
    int first;
    int second;
    int dev0;
    int dev1;

    env.fw.boot();
    make_balanced_pool(32);
    prefill();
    clear_log_and_irq();
    env.sb.account_host = 1;

    first = int'($urandom % 5);
    mark_channel(first, dev0, dev1);
    chans = '{first, first};
    devs  = '{dev0, dev1};
    phase("two marked devices failing in one channel", chans, devs);

    // A second channel with both marks used and failing as well
    second = (first + 1 + int'($urandom % 4)) % 5;
    mark_channel(second, dev0, dev1);
    chans.push_back(second);
    chans.push_back(second);
    devs.push_back(dev0);
    devs.push_back(dev1);
    phase("two channels, each with two marked devices failing", chans, devs);
    env.clear_faults();
  endtask
endclass

// ---------------------------------------------------------------------------
// Error log order, overflow and interrupt causes
// ---------------------------------------------------------------------------

class test_error_log extends sf_host_test_base;
  function new();
    super.new("test_error_log");
    watchdog = 400000;
  endfunction

  function void configure();
    env.fw.auto_mark      = 1;
    env.fw.auto_kill      = 1;
    env.fw.dev_threshold  = 4;
    env.fw.chan_threshold = 3;
    env.fw.dev_leak       = 65535;
    env.fw.chan_leak      = 1;
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 12 + int'($urandom % 5);
    random_alert_timing();
  endfunction

  function bit [39:0] pick(int group, int index);
    int count;
    count = 0;
    foreach (pool[i]) begin
      if (pool_group(i) != group) continue;
      if (count == index) return pool[i];
      count++;
    end
    return pool[0];
  endfunction

  task body();
    int        chan_alert[2];
    int        chan_mark;
    int        dev_mark;
    int        chan_kill;
    int        dev_kill[2];
    int        reads;
    int        events;
    int        held;
    int        others;
    bit        hit;
    bit        killed;
    bit [39:0] blank[$];
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] addr;
    bit        valid;
    bit        found;
    bit [9:0]  causes;
    sf_axi_txn read;
    sf_axi_txn burst[$];

    sf_tb_report::info(alert_timing());
    env.fw.boot();
    start_watch();
    make_balanced_pool(32);
    prefill();
    clear_log_and_irq();
    env.fw.write(SF_REG_IRQ_ENABLE, '1);
    env.sb.account_host = 1;

    chan_alert[0] = int'($urandom % 5);
    chan_alert[1] = (chan_alert[0] + 1 + int'($urandom % 4)) % 5;
    do chan_kill = int'($urandom % 5); while (chan_kill == chan_alert[0] || chan_kill == chan_alert[1]);
    do chan_mark = int'($urandom % 5); while (chan_mark == chan_kill);
    dev_mark = int'($urandom % 10);

    // Alert retries: one entry each, naming the alerting channel
    begin_counts();
    for (int i = 0; i < 2; i++) begin
      fork
        aim(chan_alert[i], 0, TargetRead, 4000, hit);
        begin
          env.wait_cycles(4);
          read_alone(i, pick(0, i), 8'h01, read);
        end
      join
      if (!hit) sf_tb_report::error($sformatf("no RD on channel %0d took the CA-parity error", chan_alert[i]));
      env.wait_cycles(4 * env.fw.alert_window);
      take_model_entries();
      expect_entry(int'(ERR_ALERT), -1, chan_alert[i], -1, -1);
    end
    check_log_order("alert retries");
    if (env.sys.irq !== 1'b1) sf_tb_report::error("irq_o low with ALERT pending and every cause enabled");
    check_irq("alert retries", irq_bit(SF_REG_IRQ_STATUS_ALERT_LSB), 10'h3ff);
    env.wait_cycles(4);
    if (env.sys.irq !== 1'b0) sf_tb_report::error("irq_o high after IRQ_STATUS was cleared");

    // Uncorrectable lines
    begin_counts();
    fresh_lines(-1, 2, blank);
    foreach (blank[i]) begin
      read_alone(i, blank[i], 8'h02, read);
      take_model_entries();
    end
    check_log_order("never-written lines");
    check_counts("never-written lines");
    check_irq("never-written lines", irq_bit(SF_REG_IRQ_STATUS_UE_LSB), 10'h3ff);

    // Corrections of one device in group 0 until its bucket takes a mark, then group 1
    begin_counts();
    env.device_fault(-1, chan_mark, dev_mark, 1, random_pattern());
    for (int i = 0; i < env.fw.dev_threshold + 1; i++) begin
      read_alone(i % 4, pick(0, 2 + i), 8'h03, read);
      take_model_entries();
      if (i == env.fw.dev_threshold - 1) begin
        expect_entry(int'(ERR_MARK), 0, chan_mark, dev_mark, 0);
        env.ras.set_mark(0, 0, chan_mark, dev_mark);
      end
    end
    for (int i = 0; i < 2; i++) begin
      read_alone(i, pick(1, i), 8'h04, read);
      take_model_entries();
    end
    check_log_order("device corrections and a mark");
    check_counts("device corrections and a mark");
    check_irq("device corrections and a mark",
              irq_bit(SF_REG_IRQ_STATUS_CE_LSB) | irq_bit(SF_REG_IRQ_STATUS_MARK_LSB), 10'h3ff);
    env.clear_faults();

    // Suspect lines in one channel until its bucket kills it. Channel buckets leaked every cycle
    // until now, so the alerts and UE lines above left them empty.
    env.fw.write(SF_REG_RAS_CHAN, sf_firmware::field(env.fw.chan_threshold, 0) | sf_firmware::field(65535, 16));
    env.wait_cycles(200);
    begin_counts();
    watch_kill[chan_kill] = 0;
    dev_kill[0] = int'($urandom % 10);
    dev_kill[1] = (dev_kill[0] + 1 + int'($urandom % 9)) % 10;
    env.device_fault(-1, chan_kill, dev_kill[0], 1, random_pattern());
    env.device_fault(-1, chan_kill, dev_kill[1], 1, random_pattern());
    killed = 0;
    reads  = 0;
    for (int i = 0; i < 12 && !killed; i++) begin
      read_alone(i % 4, pick(i % 2, 8 + i), 8'h05, read);
      reads++;
      take_model_entries();
      if (env.ras.chan_ue[chan_kill] >= env.fw.chan_threshold) begin
        killed = 1;
        expect_entry(int'(ERR_CHAN_KILL), -1, chan_kill, -1, -1);
        env.ras.killed[chan_kill]    = 1;
        env.killed[chan_kill]        = 1;
        env.kill_seen                = 1;
        env.in_service[chan_kill]    = 0;
        env.phy[chan_kill].set_checking(0);
      end
    end
    if (!killed) sf_tb_report::error($sformatf("channel %0d never became suspect %0d times", chan_kill,
                                               env.fw.chan_threshold));
    read_alone(0, pick(0, 30), 8'h06, read);
    take_model_entries();
    check_log_order("suspect lines and a bucket kill");
    check_counts("suspect lines and a bucket kill");
    check_chan_states(5'(1 << chan_kill));
    causes = irq_bit(SF_REG_IRQ_STATUS_CE_LSB) | irq_bit(SF_REG_IRQ_STATUS_CHAN_KILL_LSB);
    if (env.ras.line_ue != 0) causes |= irq_bit(SF_REG_IRQ_STATUS_UE_LSB);
    if (env.ras.unblamed_lines != 0) causes |= irq_bit(SF_REG_IRQ_STATUS_UNBLAMED_LSB);
    check_irq("suspect lines and a bucket kill", causes, 10'h3ff);
    env.clear_faults();

    // Both groups at full rate with an unmarked failing device: the log fills and overflows
    env.fw.auto_mark = 0;
    env.fw.auto_kill = 0;
    env.fw.set_ras_ctrl();
    env.fw.write(SF_REG_MARK_BASE + 4 * chan_mark, 0);
    env.ras.mark_count[0][0][chan_mark] = 0;
    begin_counts();
    env.device_fault(-1, chan_mark, dev_mark, 1, random_pattern());
    set_backpressure(100, 0);
    for (int i = 0; i < 192; i++) burst.push_back(env.read_line(i % 4, pool[i % pool.size()], 8'(i % 16)));
    env.drain();
    env.wait_cycles(64);
    take_model_entries();
    events = want.size();
    env.fw.read(SF_REG_LOG_STATUS, status);
    held   = int'(status[5:0]);
    others = 0;
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.log_pop(valid, info, addr);
      if (!valid) break;
      found = 0;
      foreach (want[k]) begin
        if (entry_matches(want[k], info, addr)) begin
          want.delete(k);
          found = 1;
          break;
        end
      end
      if (!found) others++;
    end
    env.fw.read(SF_REG_LOG_STATUS, status);
    $display("log at full rate: %0d decode events, %0d entries held, OVERFLOW +%0d, %0d held entries not among the events",
             events, held, int'(status[31:16]) - overflow_before, others);
    if (held != ErrorLogDepth || others != 0 || held + int'(status[31:16]) - overflow_before != events)
      sf_tb_report::error($sformatf("log at full rate: %0d held plus %0d lost, %0d events", held,
                                    int'(status[31:16]) - overflow_before, events));
    check_counts("log at full rate");
    check_irq("log at full rate", irq_bit(SF_REG_IRQ_STATUS_CE_LSB) | irq_bit(SF_REG_IRQ_STATUS_LOG_OVERFLOW_LSB),
              10'h3ff);
    env.clear_faults();
    env.fw.write(SF_REG_IRQ_ENABLE, 0);
  endtask
endclass

// ---------------------------------------------------------------------------
// Reset in mid-traffic, mid-retry, mid-init and mid-commit
// ---------------------------------------------------------------------------

class test_reset_points extends sf_host_test_base;
  longint enable_cycle = -1;
  bit     enable_watch;
  int     early_commands;

  function new();
    super.new("test_reset_points");
    watchdog = 800000;
  endfunction

  function void configure();
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 10 + int'($urandom % 10);
    random_alert_timing();
  endfunction

  // Cycle in which the APB write that sets CTRL.ENABLE completes
  task start_enable_watch();
    if (enable_watch) return;
    enable_watch = 1;
    fork
      forever begin
        @(posedge env.sys.clk);
        if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready && env.apb_vif.pwrite &&
            env.apb_vif.paddr == 16'(SF_REG_CTRL) && env.apb_vif.pwdata[SF_REG_CTRL_ENABLE_LSB])
          enable_cycle = env.now();
      end
    join_none
  endtask

  // Until ENABLE only the init list may reach the PHY, so no refresh and no traffic
  local function void check_quiet();
    phy_row_t row;
    phy_col_t col;
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        row = env.phy_vif[c].row[g];
        col = env.phy_vif[c].col[g];
        if (!(row.op inside {ROW_NOP, ROW_PREAB}) || !(col.op inside {COL_NOP, COL_MRW, COL_MRR})) begin
          early_commands++;
          if (early_commands <= 4)
            sf_tb_report::error($sformatf("channel %0d%s got %s / %s before CTRL.ENABLE", c, g ? "B" : "A",
                                          row.op.name(), col.op.name()));
        end
      end
    end
  endfunction

  task start_quiet_watch();
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n && !env.enabled) check_quiet();
      end
    join_none
  endtask

  task load_init_list();
    bit [63:0] entries[$];
    env.fw.init_list(entries);
    foreach (entries[i]) begin
      env.fw.write(SF_REG_INIT_BASE + 8 * i, entries[i][31:0]);
      env.fw.write(SF_REG_INIT_BASE + 8 * i + 4, entries[i][63:32]);
    end
    env.fw.write(SF_REG_INIT_LEN, entries.size());
  endtask

  // Reset for 60 cycles, then the register state right after release. With held, an APB read
  // of ID starts in reset and may complete only after it, otherwise the read starts in the
  // first cycle after release.
  task reset_here(string what, bit held = 0);
    bit [31:0] id;
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] entries[$];
    bit        slverr;
    longint    assert_cycle;
    longint    release_cycle;
    longint    done_cycle;

    stop_traffic = 1;
    env.reset_assert();
    assert_cycle = env.now();
    env.forget_channel_states();
    forget_kills();

    // A retry cut short leaves DIMMs that dropped commands apart until the init list closes every bank
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        env.phy[c].dimm[g].diverged       = 1;
        env.phy[c].dimm[g].diverged_cycle = env.phy[c].cycle;
      end
    end
    wait_traffic();
    stop_traffic = 0;
    env.wait_cycles(4);

    done_cycle    = -1;
    release_cycle = -1;
    fork
      begin
        if (held) begin
          env.apb.access(0, 16'(SF_REG_ID), 0, id, slverr);
          done_cycle = env.now();
        end
      end
      begin
        env.wait_cycles(60);
        env.reset_release();
        release_cycle = env.now();
      end
    join
    if (!held) begin
      env.apb.access(0, 16'(SF_REG_ID), 0, id, slverr);
      done_cycle = env.now();
    end
    sf_tb_report::info($sformatf("%s: reset from cycle %0d to %0d, APB read of ID %s completed in cycle %0d", what,
                                 assert_cycle, release_cycle, held ? "held across it" : "after it", done_cycle));
    if (done_cycle <= release_cycle || slverr || id != 32'h5F52_0100)
      sf_tb_report::error($sformatf("%s: APB read of ID completed in cycle %0d (reset released in %0d), %08h, pslverr %0d",
                                    what, done_cycle, release_cycle, id, slverr));
    env.fw.check(SF_REG_CTRL, 0, '1, {what, ": CTRL after reset"});

    // The init-list RAM keeps its content through the reset
    env.fw.init_list(entries);
    for (int i = 0; i < entries.size() && i < 6; i++) begin
      env.fw.read(SF_REG_INIT_BASE + 8 * i, low);
      env.fw.read(SF_REG_INIT_BASE + 8 * i + 4, high);
      if ({high, low} != entries[i])
        sf_tb_report::error($sformatf("%s: init-list entry %0d reads %08h_%08h after reset, %016h was written", what,
                                      i, high, low, entries[i]));
    end

    // Every register back at its reset value
    env.fw.check(SF_REG_CHAN_STATE, 0, '1, {what, ": CHAN_STATE after reset"});
    env.fw.check(SF_REG_IRQ_STATUS, 0, '1, {what, ": IRQ_STATUS after reset"});
    env.fw.check(SF_REG_LOG_STATUS, 0, '1, {what, ": LOG_STATUS after reset"});
    env.fw.check(SF_REG_LINE_CE, 0, '1, {what, ": LINE_CE after reset"});
    env.fw.check(SF_REG_WALK_POS0, 0, '1, {what, ": WALK_POS0 after reset"});
    env.fw.read(SF_REG_STATUS, value);
    if (value[SF_REG_STATUS_INIT_BUSY_LSB] || value[SF_REG_STATUS_REBUILD_BUSY_LSB] ||
        value[SF_REG_STATUS_COMMIT_PENDING_LSB])
      sf_tb_report::error($sformatf("%s: STATUS %08h after reset", what, value));
  endtask

  // Requests wait on every port before ENABLE; each is taken in the first cycle after
  task boot_with_waiting(string what);
    sf_axi_txn reads[4];
    sf_axi_txn writes[4];
    sf_axi_txn check;
    bit [31:0] id;
    bit        slverr;
    longint    apb_start;

    set_backpressure(100, 0);
    apb_start = env.now();
    env.apb.access(0, 16'(SF_REG_ID), 0, id, slverr);
    if (slverr || id != 32'h5F52_0100)
      sf_tb_report::error($sformatf("%s: APB read right after reset returned %08h, pslverr %0d", what, id, slverr));
    for (int p = 0; p < 4; p++) begin
      reads[p]  = env.read_line(p, pool[p], 8'(p));
      writes[p] = env.write_line(p, env.map.random_line(), 8'(p + 4), env.random_line_data());
    end
    env.fw.ctrl = 0;
    env.fw.program_core();
    env.fw.run_init();
    for (int p = 0; p < 4; p++)
      if (reads[p].accept_time >= 0 || writes[p].accept_time >= 0)
        sf_tb_report::error($sformatf("%s: port %0d accepted a request before CTRL.ENABLE", what, p));
    enable_cycle = -1;
    env.fw.enable();
    for (int p = 0; p < 4; p++) begin
      env.wait_done(reads[p], 20000);
      env.wait_done(writes[p], 20000);
    end
    for (int p = 0; p < 4; p++) begin
      $display("%s: port %0d took AR %0d and AW %0d cycles after the ENABLE write", what, p,
               reads[p].accept_time - enable_cycle, writes[p].accept_time - enable_cycle);
      if (reads[p].accept_time > enable_cycle + 1 || writes[p].accept_time > enable_cycle + 1)
        sf_tb_report::error($sformatf("%s: port %0d took AR %0d and AW %0d cycles after ENABLE was set, at most 1 expected",
                                      what, p, reads[p].accept_time - enable_cycle,
                                      writes[p].accept_time - enable_cycle));
      check = env.read_line(p, writes[p].line, 8'(p + 8));
      env.wait_done(check, 20000);
      if (check.resp != 2'b00 || check.rline != writes[p].data)
        sf_tb_report::error($sformatf("%s: first write of port %0d did not read back", what, p));
    end
  endtask

  // Lines untouched since the last idle keep their data, the others hold old or new data
  task after_reset(string what);
    write_pct = 0;
    set_backpressure(80, 1);
    traffic(40);
    env.drain();
    write_pct = 40;
    env.fw.wait_idle();
    sf_tb_report::info($sformatf("%s: traffic resumed and the pool read back", what));
  endtask

  task body();
    bit        hit;
    int        chan;
    bit [31:0] status;
    bit [63:0] entries[$];
    longint    start;

    start_enable_watch();
    start_quiet_watch();
    start_watch();
    env.fw.boot();
    make_pool(48);
    prefill();
    env.fw.wait_idle();

    // Mid-traffic
    set_backpressure(80, 1);
    traffic_background(4000);
    env.wait_cycles(600 + int'($urandom % 600));
    reset_here("mid-traffic");
    boot_with_waiting("mid-traffic");
    after_reset("mid-traffic");

    // Mid-retry: the reset lands while the alert of a dropped command is high
    traffic_background(4000);
    env.wait_cycles(300);
    chan = int'($urandom % 5);
    aim(chan, int'($urandom % 2), TargetRead, 4000, hit);
    if (!hit) sf_tb_report::error("no RD took the CA-parity error before the reset");
    start = env.now();
    while (env.phy_vif[chan].alert !== 1'b1 && env.now() - start < 100) env.wait_cycles(1);
    if (env.phy_vif[chan].alert !== 1'b1) sf_tb_report::error("the alert never rose before the reset");
    env.wait_cycles(1 + int'($urandom % 6));
    reset_here("mid-retry");
    boot_with_waiting("mid-retry");
    after_reset("mid-retry");

    // Mid-init: the list is playing
    reset_here("before the init list");
    env.fw.ctrl = 0;
    env.fw.program_core();
    load_init_list();
    env.fw.write(SF_REG_CTRL, sf_firmware::field(1, SF_REG_CTRL_INIT_START_LSB));
    env.fw.init_list(entries);
    env.wait_cycles(20 + int'($urandom % (int'(entries[0][63:48]) + 40)));
    env.fw.read(SF_REG_STATUS, status);
    if (!status[SF_REG_STATUS_INIT_BUSY_LSB])
      sf_tb_report::error($sformatf("STATUS %08h before the mid-init reset, INIT_BUSY expected", status));
    reset_here("mid-init");
    boot_with_waiting("mid-init");
    after_reset("mid-init");

    // Mid-commit: the groups are draining for a shadow timing set
    traffic_background(4000);
    env.wait_cycles(300);
    for (int i = 0; i < SF_TIMING_COUNT; i++)
      env.fw.write(SF_REG_SHADOW_RCD + 4 * i, sf_firmware::timing_value(env.tm.to_regs(), i));
    env.fw.write(SF_REG_CTRL, env.fw.ctrl | sf_firmware::field(1, SF_REG_CTRL_COMMIT_LSB));
    env.wait_cycles(2 + int'($urandom % 24));
    reset_here("mid-commit");
    boot_with_waiting("mid-commit");
    after_reset("mid-commit");

    // Idle, with an APB access in flight as the reset starts and ends
    reset_here("APB read held across the reset", 1);
    boot_with_waiting("APB read held across the reset");
    after_reset("APB read held across the reset");
    $display("reset points: six resets, %0d commands other than the init list's before ENABLE", early_commands);
  endtask
endclass

function automatic sf_test_base sf_test_create_host(string name);
  test_never_written never_written;
  test_axi_shapes    axi_shapes;
  test_outstanding   outstanding;
  test_two_marks     two_marks;
  test_error_log     error_log;
  test_reset_points  reset_points;
  case (name)
    "test_never_written": begin never_written = new(); return never_written; end
    "test_axi_shapes":    begin axi_shapes = new(); return axi_shapes; end
    "test_outstanding":   begin outstanding = new(); return outstanding; end
    "test_two_marks":     begin two_marks = new(); return two_marks; end
    "test_error_log":     begin error_log = new(); return error_log; end
    "test_reset_points":  begin reset_points = new(); return reset_points; end
    default: return null;
  endcase
endfunction
