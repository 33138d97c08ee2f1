// Alert retry, stuck-alert and channel-loss tests

virtual class sf_alert_test_base extends sf_test_base;
  // Commands a CA-parity or write-CRC error is aimed at
  localparam int TargetNone    = 0;
  localparam int TargetRead    = 1;
  localparam int TargetWrite   = 2;
  localparam int TargetRefresh = 3;
  localparam int TargetAct     = 4;
  localparam int TargetCrc     = 5;

  // Armed targets and what they hit
  int        target[5][2];
  int        hits[6];
  int        reads_in_window;
  int        reads_dropped;
  longint    block_end[5];

  // Kills seen on the PHY
  bit        watch_kill[5];
  longint    kill_seen[5];
  bit        kill_updates_model = 1;

  // RD cycles of the reference channel over the last alert window
  longint    recent_reads[2][$];
  bit        watching;

  // PREabs each channel received in group 0
  int        preab_count[5];

  // Errors the PHY models have raised so far
  int        ca_seen[5];
  int        crc_seen[5];

  // Line data stamped with the line address, so a swapped read shows whose line it got
  bit [2047:0] stamped[bit [39:0]];

  function new(string name);
    super.new(name);
    forget_kills();
  endfunction

  function void forget_kills();
    foreach (kill_seen[c]) begin
      kill_seen[c]  = -1;
      watch_kill[c] = 0;
      block_end[c]  = -1;
      target[c]     = '{TargetNone, TargetNone};
    end
  endfunction

  // Legal CA-parity and write-CRC alert timing of the PHY model for the programmed window
  function void random_alert_timing();
    int crc_room;
    env.dcfg.ca_alert_delay  = 1 + int'($urandom % 12);
    env.dcfg.ca_alert_pulse  = 2 + int'($urandom % 11);
    env.dcfg.crc_alert_pulse = 1 + int'($urandom % 12);
    crc_room = env.fw.alert_window - env.dcfg.wrdata_lat - 1;
    if (crc_room > 12) crc_room = 12;
    env.dcfg.crc_alert_delay = 1 + int'($urandom % crc_room);
    if (env.dcfg.ca_alert_delay > env.fw.alert_window) env.dcfg.ca_alert_delay = env.fw.alert_window;
  endfunction

  function string alert_timing();
    return $sformatf("alert_window %0d, rd_lat_max %0d, rd_lat %0d/%0d/%0d/%0d/%0d, L_CA %0d pulse %0d, L_CRC %0d pulse %0d",
                     env.fw.alert_window, env.fw.rd_lat_max, env.dcfg.rd_lat[0], env.dcfg.rd_lat[1],
                     env.dcfg.rd_lat[2], env.dcfg.rd_lat[3], env.dcfg.rd_lat[4], env.dcfg.ca_alert_delay,
                     env.dcfg.ca_alert_pulse, env.dcfg.crc_alert_delay, env.dcfg.crc_alert_pulse);
  endfunction

  function int reference_channel(int skip);
    for (int c = 0; c < 5; c++) if (c != skip && env.in_service[c]) return c;
    return -1;
  endfunction

  function int random_channel(int skip = -1);
    int chan;
    do chan = int'($urandom % 5); while (chan == skip || !env.in_service[chan]);
    return chan;
  endfunction

  local function bit target_matches(int kind, phy_row_t row, phy_col_t col);
    case (kind)
      TargetRead:    return col.op == COL_RD;
      TargetWrite:   return col.op == COL_WR;
      TargetCrc:     return col.op == COL_WR;
      TargetRefresh: return row.op == ROW_REFAB || row.op == ROW_REFSB;
      TargetAct:     return row.op == ROW_ACT;
      default:       return 0;
    endcase
  endfunction

  // The killed channel leaves the bank, timing and stored-data checks from its first missed command
  local function void note_kill(int chan);
    kill_seen[chan]       = env.now();
    env.killed[chan]      = 1;
    env.in_service[chan]  = 0;
    env.phy[chan].set_checking(0);
    if (kill_updates_model) env.ras.killed[chan] = 1;
    sf_tb_report::info($sformatf("channel %0d left the lockstep stream", chan));
  endfunction

  // Runs just after the rising edge, when this cycle's commands are on the PHY and the
  // PHY models have not yet taken them, so an error injected here lands on this command
  local function void sample_commands();
    longint now;
    int     ref_chan;
    bit     missed;
    phy_row_t row;
    phy_col_t col;
    now = env.now();

    // Reads in flight
    for (int g = 0; g < 2; g++) begin
      ref_chan = reference_channel(-1);
      if (ref_chan >= 0 && env.phy_vif[ref_chan].col[g].op == COL_RD) recent_reads[g].push_back(now);
      while (recent_reads[g].size() != 0 && recent_reads[g][0] <= now - env.fw.alert_window)
        void'(recent_reads[g].pop_front());
    end

    // Recovery PREabs
    for (int c = 0; c < 5; c++) if (env.phy_vif[c].row[0].op == ROW_PREAB) preab_count[c]++;

    // Kills
    for (int c = 0; c < 5; c++) begin
      if (!watch_kill[c] || kill_seen[c] >= 0) continue;
      ref_chan = reference_channel(c);
      if (ref_chan < 0) continue;
      missed = 0;
      for (int g = 0; g < 2; g++) begin
        if (env.phy_vif[ref_chan].row[g].op != ROW_NOP && env.phy_vif[c].row[g].op == ROW_NOP) missed = 1;
        if (env.phy_vif[ref_chan].col[g].op != COL_NOP && env.phy_vif[c].col[g].op == COL_NOP) missed = 1;
      end
      if (missed) note_kill(c);
    end

    // Errors raised on the last falling edge
    for (int c = 0; c < 5; c++) begin
      if (env.phy[c].ca_errors != ca_seen[c]) begin
        ca_seen[c] = env.phy[c].ca_errors;
        if (block_end[c] < now - 1 + env.dcfg.ca_alert_delay + env.dcfg.ca_alert_pulse)
          block_end[c] = now - 1 + env.dcfg.ca_alert_delay + env.dcfg.ca_alert_pulse;
        sf_tb_report::info($sformatf("CA-parity error on channel %0d", c));
      end
      if (env.phy[c].crc_errors != crc_seen[c]) begin
        crc_seen[c] = env.phy[c].crc_errors;
        sf_tb_report::info($sformatf("write-CRC error on channel %0d", c));
      end
    end

    // The bank check would take a DIMM back as soon as its closed banks happen to match the
    // others, but it keeps dropping commands until the alert pulse ends, so we hold it apart
    for (int c = 0; c < 5; c++) begin
      if (block_end[c] < 0 || now > block_end[c]) continue;
      for (int g = 0; g < 2; g++) begin
        if (!env.phy[c].dimm[g].diverged) begin
          env.phy[c].dimm[g].diverged       = 1;
          env.phy[c].dimm[g].diverged_cycle = env.phy[c].cycle;
        end
      end
    end

    // Reads swallowed by a CA-parity block
    for (int c = 0; c < 5; c++) begin
      if (block_end[c] < 0 || now >= block_end[c]) continue;
      for (int g = 0; g < 2; g++) if (env.phy_vif[c].col[g].op == COL_RD) reads_dropped++;
    end

    // Armed errors
    for (int c = 0; c < 5; c++) begin
      for (int g = 0; g < 2; g++) begin
        if (target[c][g] == TargetNone) continue;
        row = env.phy_vif[c].row[g];
        col = env.phy_vif[c].col[g];
        if (!target_matches(target[c][g], row, col)) continue;
        hits[target[c][g]]++;
        if (target[c][g] == TargetCrc) begin
          env.phy[c].dimm[g].inject_write_crc();
        end else begin
          env.phy[c].dimm[g].inject_ca_parity();
          reads_in_window += recent_reads[0].size() + recent_reads[1].size();
          block_end[c] = now + env.dcfg.ca_alert_delay + env.dcfg.ca_alert_pulse;
        end
        target[c][g] = TargetNone;
      end
    end
  endfunction

  task start_watch();
    if (watching) return;
    watching = 1;
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n) sample_commands();
      end
    join_none
  endtask

  // Arms an error for the next matching command on (chan, group); returns 0 when none came
  task aim(int chan, int group, int kind, int limit, output bit hit);
    target[chan][group] = kind;
    for (int i = 0; i < limit && target[chan][group] != TargetNone; i++) env.wait_cycles(1);
    hit = (target[chan][group] == TargetNone);
    target[chan][group] = TargetNone;
  endtask

  task wait_kill(int chan, int limit);
    bit [31:0] state;
    longint    start;
    start = env.now();
    while (kill_seen[chan] < 0 && env.now() - start < limit) env.wait_cycles(1);
    if (kill_seen[chan] < 0) begin
      env.fw.read(SF_REG_CHAN_STATE, state);
      sf_tb_report::error($sformatf("channel %0d still receives commands %0d cycles after its alert stuck (CHAN_STATE %03h)",
                                    chan, limit, state));
    end
  endtask

  task check_chan_states(bit [4:0] expect_killed);
    bit [31:0] state;
    bit [1:0]  expected;
    env.fw.read(SF_REG_CHAN_STATE, state);
    for (int c = 0; c < 5; c++) begin
      expected = expect_killed[c] ? 2'(CH_KILLED) : 2'(CH_HEALTHY);
      if (state[2 * c +: 2] != expected)
        sf_tb_report::error($sformatf("CHAN_STATE channel %0d reads %0d, expected %0d (register %03h)", c,
                                      state[2 * c +: 2], expected, state));
    end
  endtask

  // Pops the whole error log; counts[type] and per-channel counts of alerts and kills
  task read_log(output int counts[8], output int alerts[5], output int kills[5], output int lost);
    bit [31:0] status;
    bit [31:0] info;
    foreach (counts[i]) counts[i] = 0;
    foreach (alerts[c]) begin
      alerts[c] = 0;
      kills[c]  = 0;
    end
    env.fw.read(SF_REG_LOG_STATUS, status);
    lost = int'(status[31:16]);
    for (int i = 0; i < 2 * ErrorLogDepth; i++) begin
      env.fw.read(SF_REG_LOG_INFO, info);
      if (!info[31]) break;
      counts[info[10:8]]++;
      if (info[10:8] == 3'(ERR_ALERT)) alerts[info[3:1]]++;
      if (info[10:8] == 3'(ERR_CHAN_KILL)) kills[info[3:1]]++;
      env.fw.write(SF_REG_LOG_POP, 1);
    end
  endtask

  task clear_log_and_irq();
    int counts[8];
    int alerts[5];
    int kills[5];
    int lost;
    read_log(counts, alerts, kills, lost);
    env.fw.write(SF_REG_IRQ_STATUS, '1);
  endtask

  function bit [2047:0] stamped_data(bit [39:0] line);
    bit [2047:0] data;
    data        = env.random_line_data();
    data[39:0]  = line;
    data[2047:2008] = ~line;
    return data;
  endfunction

  // Pool lines written once each with stamped data
  task fill_stamped(int count);
    make_pool(count);
    foreach (pool[i]) begin
      if (stamped.exists(pool[i])) continue;
      stamped[pool[i]] = stamped_data(pool[i]);
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      void'(env.write_line(i % 4, pool[i], random_id(), stamped[pool[i]]));
    end
    env.drain();
  endtask

  function int check_stamped(sf_axi_txn reads[$], string what);
    int bad;
    bad = 0;
    foreach (reads[i]) begin
      sf_axi_txn t;
      t = reads[i];
      if (t.resp != 2'b00) begin
        bad++;
        sf_tb_report::error($sformatf("%s: read of line %0h returned response %0d", what, t.line, t.resp));
      end else if (t.rline != stamped[t.line]) begin
        bad++;
        if (stamped.exists(t.rline[39:0]) && t.rline == stamped[t.rline[39:0]])
          sf_tb_report::error($sformatf("%s: read of line %0h returned the data of line %0h", what, t.line,
                                        t.rline[39:0]));
        else
          sf_tb_report::error($sformatf("%s: read of line %0h returned wrong data with OKAY", what, t.line));
      end
    end
    return bad;
  endfunction

  // Reads every pool line once and expects OKAY; the scoreboard checks the data
  task read_back(string what);
    sf_axi_txn reads[$];
    int        errors;
    foreach (pool[i]) begin
      while (env.agent[i % 4].pending() > depth) env.wait_cycles(1);
      reads.push_back(env.read_line(i % 4, pool[i], random_id()));
    end
    env.drain();
    errors = 0;
    foreach (reads[i]) if (reads[i].resp != 2'b00) errors++;
    if (errors != 0) sf_tb_report::error($sformatf("%s: %0d of %0d read-back lines not OKAY", what, errors, reads.size()));
    sf_tb_report::info($sformatf("%s: %0d lines read back", what, reads.size()));
  endtask

  function int alert_count(bit crc);
    int total;
    total = 0;
    for (int c = 0; c < 5; c++) total += crc ? env.phy[c].crc_errors : env.phy[c].ca_errors;
    return total;
  endfunction
endclass

class test_alert_retry extends sf_alert_test_base;
  function new();
    super.new("test_alert_retry");
    watchdog = 600000;
  endfunction

  function void configure();
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 8 + int'($urandom % 17);
    random_alert_timing();
  endfunction

  task body();
    int        injections;
    int        chan;
    int        group;
    int        roll;
    int        missed;
    bit        hit;
    bit [31:0] status;

    sf_tb_report::info(alert_timing());
    env.fw.boot();
    make_pool(160);
    prefill();
    start_watch();

    set_backpressure(80, 1);
    write_pct = 50;
    id_count  = 16;
    traffic_background(1000000);

    // Errors on random commands, on refreshes and on the commands right after them
    injections = 48;
    missed     = 0;
    for (int i = 0; i < injections; i++) begin
      env.wait_cycles(60 + int'($urandom % 240));
      chan  = random_channel();
      group = int'($urandom % 2);
      roll  = int'($urandom % 100);
      if (roll < 25) begin
        env.phy[chan].dimm[group].inject_ca_parity();
        hit = 1;
      end else if (roll < 45) begin
        aim(chan, group, TargetCrc, 2000, hit);
      end else if (roll < 65) begin
        aim(chan, group, TargetRefresh, 4 * int'(env.tm.to_regs().refi), hit);
      end else if (roll < 75) begin
        aim(chan, group, TargetRefresh, 4 * int'(env.tm.to_regs().refi), hit);
        if (hit) env.phy[random_channel()].dimm[int'($urandom % 2)].inject_ca_parity();
      end else if (roll < 90) begin
        aim(chan, group, TargetWrite, 2000, hit);
      end else begin
        aim(chan, group, TargetAct, 2000, hit);
      end
      if (!hit) missed++;
    end
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain();

    sf_tb_report::info($sformatf("%0d CA-parity and %0d write-CRC alerts raised; hits on REF %0d, WR %0d, ACT %0d, CRC %0d; %0d aims missed",
                                 alert_count(0), alert_count(1), hits[TargetRefresh], hits[TargetWrite],
                                 hits[TargetAct], hits[TargetCrc], missed));
    if (alert_count(0) == 0 || alert_count(1) == 0) sf_tb_report::error("not every alert kind was raised");
    if (hits[TargetRefresh] == 0) sf_tb_report::error("no CA-parity error landed on a refresh");

    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_ALERT_LSB]) sf_tb_report::error("IRQ_STATUS.ALERT not set after alert retries");
    check_chan_states(5'b00000);

    write_pct = 0;
    read_back("after alert retries");
  endtask
endclass

class test_alert_late_read extends sf_alert_test_base;
  function new();
    super.new("test_alert_late_read");
    watchdog = 400000;
  endfunction

  // Read data comes back well inside the window, so it is on hand when the alert arrives
  function void configure();
    env.fw.alert_window = 28;
    env.fw.rd_lat_max   = 16;
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 8 + int'($urandom % 9);
    random_alert_timing();
  endfunction

  task body();
    sf_axi_txn reads[$];
    bit        hit;
    int        bad;
    int        total;

    sf_tb_report::info(alert_timing());
    env.fw.boot();
    fill_stamped(256);
    start_watch();
    set_backpressure(100, 0);
    id_count = 256;

    bad   = 0;
    total = 0;
    for (int round = 0; round < 12; round++) begin
      reads.delete();
      for (int p = 0; p < 4; p++)
        for (int i = 0; i < 48; i++) reads.push_back(env.read_line(p, pool[$urandom % pool.size()], random_id()));
      for (int k = 0; k < 3; k++) begin
        env.wait_cycles(20 + int'($urandom % 100));
        aim(random_channel(), int'($urandom % 2), TargetRead, 400, hit);
      end
      env.drain(50000);
      bad += check_stamped(reads, $sformatf("round %0d", round));
      total += reads.size();
    end

    sf_tb_report::info($sformatf("%0d reads, %0d CA-parity errors on RDs with %0d reads inside their window",
                                 total, hits[TargetRead], reads_in_window));
    if (hits[TargetRead] == 0 || reads_in_window == 0)
      sf_tb_report::error("no CA-parity error landed while reads were inside their window");
    if (bad != 0) sf_tb_report::error($sformatf("%0d reads did not return their own line with OKAY", bad));
  endtask
endclass

class test_alert_killed_deadline extends sf_alert_test_base;
  function new();
    super.new("test_alert_killed_deadline");
    watchdog = 400000;
  endfunction

  // A short rd_lat_max and the latest legal CA alert, so a deadline taken from rd_lat_max
  // alone would declare the dropped channel missing before the alert arrives
  function void configure();
    env.fw.alert_window = 20;
    env.fw.rd_lat_max   = 10;
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 8 + int'($urandom % 3);
    random_alert_timing();
    env.dcfg.ca_alert_delay = 12;
  endfunction

  task body();
    sf_axi_txn reads[$];
    int        dead;
    bit        hit;
    int        bad;

    sf_tb_report::info(alert_timing());
    env.fw.boot();
    fill_stamped(192);
    dead = int'($urandom % 5);
    env.kill_channel(dead);
    env.wait_cycles(64);
    sf_tb_report::info($sformatf("channel %0d killed by firmware", dead));
    start_watch();
    set_backpressure(100, 0);
    id_count = 256;

    bad = 0;
    for (int round = 0; round < 10; round++) begin
      reads.delete();
      for (int p = 0; p < 4; p++)
        for (int i = 0; i < 40; i++) reads.push_back(env.read_line(p, pool[$urandom % pool.size()], random_id()));
      for (int k = 0; k < 3; k++) begin
        env.wait_cycles(20 + int'($urandom % 80));
        aim(random_channel(dead), int'($urandom % 2), TargetRead, 400, hit);
      end
      env.drain(50000);
      bad += check_stamped(reads, $sformatf("round %0d", round));
    end

    sf_tb_report::info($sformatf("%0d CA-parity errors on RDs, %0d RDs dropped by the DIMM block",
                                 hits[TargetRead], reads_dropped));
    if (reads_dropped == 0) sf_tb_report::error("no RD was dropped by a CA-parity block");
    if (bad != 0) sf_tb_report::error($sformatf("%0d reads with one channel killed did not return their line with OKAY", bad));
  endtask
endclass

class test_stuck_alert_kill extends sf_alert_test_base;
  function new();
    super.new("test_stuck_alert_kill");
    watchdog = 400000;
  endfunction

  function void configure();
    env.fw.retry_limit = 2 + int'($urandom % 5);
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 8 + int'($urandom % 17);
    random_alert_timing();
  endfunction

  task body();
    int        chan;
    longint    stuck_at;
    int        preab_before;
    int        counts[8];
    int        alerts[5];
    int        kills[5];
    int        lost;
    bit [31:0] status;
    bit [4:0]  expect_killed;

    sf_tb_report::info($sformatf("RETRY_LIMIT %0d, %s", env.fw.retry_limit, alert_timing()));
    env.fw.boot();
    make_pool(128);
    prefill();
    clear_log_and_irq();
    start_watch();

    set_backpressure(80, 1);
    traffic_background(1000000);
    env.wait_cycles(600 + int'($urandom % 900));

    chan = int'($urandom % 5);
    watch_kill[chan] = 1;
    stuck_at = env.now();
    preab_before = preab_count[chan];
    env.phy[chan].stuck_alert = 1;
    sf_tb_report::info($sformatf("alert of channel %0d stuck", chan));
    wait_kill(chan, 20000);
    if (kill_seen[chan] >= 0)
      sf_tb_report::info($sformatf("channel %0d killed %0d cycles after its alert stuck, after %0d recovery PREabs",
                                   chan, kill_seen[chan] - stuck_at, preab_count[chan] - preab_before));

    env.wait_cycles(2000);
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain(50000);

    expect_killed = '0;
    expect_killed[chan] = 1'b1;
    check_chan_states(expect_killed);

    read_log(counts, alerts, kills, lost);
    sf_tb_report::info($sformatf("log: %0d alert retries of channel %0d, %0d kills, %0d UE, %0d orphan, %0d lost",
                                 alerts[chan], chan, kills[chan], counts[ERR_UE], counts[ERR_ORPHAN_DATA], lost));
    if (lost != 0) sf_tb_report::error("error log overflowed, so the retry count cannot be checked");
    if (alerts[chan] != env.fw.retry_limit)
      sf_tb_report::error($sformatf("%0d alert retries logged for channel %0d before its kill, RETRY_LIMIT is %0d",
                                    alerts[chan], chan, env.fw.retry_limit));
    if (kills[chan] != 1) sf_tb_report::error($sformatf("%0d kill entries logged for channel %0d", kills[chan], chan));
    if (counts[ERR_UE] != 0) sf_tb_report::error("UE logged while one channel was lost");

    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_ALERT_LSB] || !status[SF_REG_IRQ_STATUS_CHAN_KILL_LSB])
      sf_tb_report::error($sformatf("IRQ_STATUS %03h after a stuck-alert kill, ALERT and CHAN_KILL expected", status));

    write_pct = 0;
    read_back("after the stuck-alert kill");
    if (env.sb.reads_ue != 0) sf_tb_report::error($sformatf("%0d reads returned SLVERR", env.sb.reads_ue));
  endtask
endclass

class test_second_stuck_alert extends sf_alert_test_base;
  function new();
    super.new("test_second_stuck_alert");
    watchdog = 300000;
  endfunction

  function void configure();
    env.fw.retry_limit = 2 + int'($urandom % 4);
    random_alert_timing();
  endfunction

  task body();
    sf_axi_txn writes[$];
    sf_axi_txn reads[$];
    int        counts[8];
    int        alerts[5];
    int        kills[5];
    int        lost;
    int        okay;
    bit [31:0] status;
    bit [39:0] line;

    sf_tb_report::info($sformatf("RETRY_LIMIT %0d, %s", env.fw.retry_limit, alert_timing()));
    env.fw.boot();
    make_pool(96);
    prefill();
    start_watch();

    // One channel out: reads still correct
    env.kill_channel(0);
    set_backpressure(80, 1);
    traffic(60);
    env.drain(50000);
    clear_log_and_irq();

    // Nothing can retire while the alert is unmasked, so every read from here on is UE
    env.ras.killed[1] = 1;
    watch_kill[1] = 1;
    env.phy[1].stuck_alert = 1;
    sf_tb_report::info("alert of channel 1 stuck with channel 0 killed");
    traffic_background(1000000);
    wait_kill(1, 20000);
    env.wait_cycles(1500);
    stop_traffic = 1;
    wait_traffic();
    stop_traffic = 0;
    env.drain(50000);
    check_chan_states(5'b00011);

    read_log(counts, alerts, kills, lost);
    sf_tb_report::info($sformatf("log: %0d alert retries of channel 1, %0d kills, %0d UE, %0d lost", alerts[1],
                                 kills[1], counts[ERR_UE], lost));
    if (kills[1] != 1) sf_tb_report::error($sformatf("%0d kill entries logged for channel 1", kills[1]));
    if (alerts[1] != env.fw.retry_limit)
      sf_tb_report::error($sformatf("%0d alert retries logged for channel 1, RETRY_LIMIT is %0d", alerts[1],
                                    env.fw.retry_limit));
    env.fw.read(SF_REG_IRQ_STATUS, status);
    if (!status[SF_REG_IRQ_STATUS_CHAN_KILL_LSB]) sf_tb_report::error("IRQ_STATUS.CHAN_KILL not set");

    // Fresh lines are still written and every read of them is answered with SLVERR
    for (int i = 0; i < 32; i++) begin
      line = env.map.random_line();
      writes.push_back(env.write_line(i % 4, line, 8'(i), env.random_line_data()));
    end
    env.drain(50000);
    foreach (writes[i]) reads.push_back(env.read_line(i % 4, writes[i].line, 8'(i)));
    env.drain(50000);
    okay = 0;
    foreach (writes[i]) if (writes[i].resp != 2'b00) sf_tb_report::error("write with two channels killed not OKAY");
    foreach (reads[i]) if (reads[i].resp == 2'b00) okay++;
    if (okay != 0) sf_tb_report::error($sformatf("%0d reads returned OKAY with two channels killed", okay));
    sf_tb_report::info($sformatf("%0d SLVERR reads in all", env.sb.reads_ue));
  endtask
endclass

class test_kill_throughput extends sf_alert_test_base;
  localparam int Warmup       = 500;
  localparam int Window       = 4000;
  localparam int LatencyReads = 64;

  bit [39:0] stream[4][$];
  bit [7:0]  stream_id[4][$];
  bit        stop_feed;
  string     phase = "saturated reads";

  function new();
    super.new("test_kill_throughput");
    watchdog = 900000;
  endfunction

  function void configure();
    env.fw.demand = 1;
  endfunction

  // One fixed read stream per port, replayed in every phase so the phases differ only in mode
  function void make_stream(int per_port);
    for (int p = 0; p < 4; p++) begin
      stream[p].delete();
      stream_id[p].delete();
      for (int i = 0; i < per_port; i++) begin
        stream[p].push_back(pool[$urandom % pool.size()]);
        stream_id[p].push_back(8'($urandom));
      end
    end
  endfunction

  task feed(int port);
    int i;
    i = 0;
    while (!stop_feed) begin
      if (env.agent[port].pending() > PortReadDepth + 8) begin
        env.wait_cycles(1);
        continue;
      end
      void'(env.read_line(port, stream[port][i], stream_id[port][i]));
      i = (i + 1) % stream[port].size();
    end
  endtask

  task start_feed();
    stop_feed = 0;
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      fork
        feed(port);
      join_none
    end
  endtask

  function int reads_done();
    int total;
    total = 0;
    foreach (env.agent[p]) total += env.agent[p].reads_done;
    return total;
  endfunction

  // Lines per cycle returned under saturated random reads on every port
  task measure_throughput(output real lines_per_cycle);
    int done_before;
    set_backpressure(100, 0);
    start_feed();
    env.wait_cycles(Warmup);
    done_before = reads_done();
    env.stats_clear();
    env.wait_cycles(Window);
    lines_per_cycle = real'(reads_done() - done_before) / real'(Window);
    env.bus.report(phase);
    env.bus.report_batches(phase);
    stop_feed = 1;
    env.drain(100000);
  endtask

  // AR handshake to first R beat with one read outstanding
  task measure_latency(output int median, output real mean, output int worst);
    sf_axi_txn read;
    int        latency[$];
    real       sum;
    sum = 0.0;
    for (int i = 0; i < LatencyReads; i++) begin
      read = env.read_line(i % 4, stream[i % 4][i], 8'(i));
      env.wait_done(read, 5000);
      latency.push_back(int'(read.first_r_time - read.accept_time));
      sum += real'(read.first_r_time - read.accept_time);
      env.wait_cycles(8);
    end
    latency.sort();
    median = latency[LatencyReads / 2];
    worst  = latency[LatencyReads - 1];
    mean   = sum / real'(LatencyReads);
  endtask

  task measure(string mode, output real lines_per_cycle, output int median);
    real mean;
    int  worst;
    phase = mode;
    measure_throughput(lines_per_cycle);
    measure_latency(median, mean, worst);
    $display("%s: read throughput %0.3f lines per cycle, unloaded read latency median %0d cycles (mean %0.1f, max %0d)",
             mode, lines_per_cycle, median, mean, worst);
  endtask

  function void compare(string mode, real healthy, int healthy_latency, real degraded, int degraded_latency);
    real ratio;
    ratio = degraded / healthy;
    $display("%s: throughput %0.1f%% of healthy (at least 98%%), latency %0d cycles more (at most 2)", mode,
             100.0 * ratio, degraded_latency - healthy_latency);
    if (ratio < 0.98)
      sf_tb_report::error($sformatf("%s: throughput %0.3f lines per cycle against %0.3f healthy", mode, degraded,
                                    healthy));
    if (degraded_latency > healthy_latency + 2)
      sf_tb_report::error($sformatf("%s: read latency %0d cycles against %0d healthy", mode, degraded_latency,
                                    healthy_latency));
  endfunction

  task body();
    real healthy;
    real garbage;
    real stuck;
    int  healthy_latency;
    int  garbage_latency;
    int  stuck_latency;
    int  chan;

    env.fw.boot();
    make_pool(512);
    prefill();
    make_stream(3000);
    start_watch();
    id_count = 256;

    measure("healthy", healthy, healthy_latency);
    if (healthy <= 0.0) sf_tb_report::fail("no read throughput in the healthy run");

    // Garbage data, then the firmware kill
    chan = int'($urandom % 5);
    env.dead_channel(chan, 1);
    traffic(40);
    env.drain(50000);
    env.kill_channel(chan);
    env.wait_cycles(64);
    measure($sformatf("channel %0d garbage and killed", chan), garbage, garbage_latency);
    compare("garbage and kill", healthy, healthy_latency, garbage, garbage_latency);

    // Fresh boot with every channel healthy, then a stuck alert under load
    env.clear_faults();
    env.reset_pulse(8);
    env.forget_channel_states();
    forget_kills();

    // The killed DIMM keeps the banks it had open at the kill until the init list's PREab
    env.in_service[chan] = 0;
    env.fw.boot();
    env.in_service[chan] = 1;
    prefill();
    chan = int'($urandom % 5);
    watch_kill[chan] = 1;
    set_backpressure(100, 0);
    start_feed();
    env.wait_cycles(300);
    env.phy[chan].stuck_alert = 1;
    wait_kill(chan, 20000);
    stop_feed = 1;
    env.drain(100000);
    measure($sformatf("channel %0d killed by a stuck alert", chan), stuck, stuck_latency);
    compare("stuck alert", healthy, healthy_latency, stuck, stuck_latency);
  endtask
endclass

function automatic sf_test_base sf_test_create_alert(string name);
  test_alert_retry           alert_retry;
  test_alert_late_read       late_read;
  test_alert_killed_deadline killed_deadline;
  test_stuck_alert_kill      stuck_kill;
  test_second_stuck_alert    second_stuck;
  test_kill_throughput       kill_throughput;
  case (name)
    "test_alert_retry":           begin alert_retry = new(); return alert_retry; end
    "test_alert_late_read":       begin late_read = new(); return late_read; end
    "test_alert_killed_deadline": begin killed_deadline = new(); return killed_deadline; end
    "test_stuck_alert_kill":      begin stuck_kill = new(); return stuck_kill; end
    "test_second_stuck_alert":    begin second_stuck = new(); return second_stuck; end
    "test_kill_throughput":       begin kill_throughput = new(); return kill_throughput; end
    default: return null;
  endcase
endfunction
