// Sees every command, write burst and alert edge of a PHY model, dropped commands included
virtual class sf_phy_observer;
  virtual function void row_command(int chan, int sub, longint cycle, phy_row_t command, bit dropped);
  endfunction

  virtual function void col_command(int chan, int sub, longint cycle, phy_col_t command, bit dropped);
  endfunction

  virtual function void write_data(int chan, int sub, longint cycle, bit stored, bit [639:0] data);
  endfunction

  virtual function void alert(int chan, longint cycle, bit level);
  endfunction
endclass

// PHY of one channel: feeds both subchannel DIMMs, returns read data, drives alert
class sf_phy_model;

  int               chan;
  virtual sf_phy_if vif;
  sf_dimm_cfg       cfg;
  sf_dram_timing    tm;
  sf_dimm_model     dimm[2];

  // Alerts of every channel, for the DIMMs' refresh windows
  static sf_alert_record alerts;

  bit     stuck_alert;
  bit     stop;
  sf_phy_observer observer;
  longint cycle;
  int     ca_errors;
  int     crc_errors;

  // Commands at DRAM clocks below this are dropped, until the CA-parity alert pulse ends
  protected longint block_until;

  protected longint pulse_start[$];
  protected longint pulse_end[$];
  protected bit     alert_driven;
  protected bit     valid_driven[2];

  function new(int chan, virtual sf_phy_if vif, sf_dimm_cfg cfg, sf_dram_timing tm);
    this.chan = chan;
    this.vif  = vif;
    this.cfg  = cfg;
    this.tm   = tm;
    if (alerts == null) alerts = new();
    for (int s = 0; s < 2; s++) begin
      dimm[s]        = new(chan, s, cfg, tm);
      dimm[s].alerts = alerts;
    end
    block_until = NeverClk;
  endfunction

  // Off while the channel is killed; a rebuild also calls replace() on both DIMMs first
  function void set_checking(bit on);
    for (int s = 0; s < 2; s++) dimm[s].check_enable = on;
  endfunction

  // Call when the controller's reset asserts
  function void controller_reset();
    for (int s = 0; s < 2; s++) dimm[s].controller_reset();
  endfunction

  function int violations();
    return dimm[0].violations + dimm[1].violations;
  endfunction

  protected function void pulse(longint start, int length);
    pulse_start.push_back(start);
    pulse_end.push_back(start + length);
  endfunction

  protected function void ca_error(longint now);
    ca_errors++;
    block_until = 8 * (cycle + longint'(cfg.ca_alert_delay) + longint'(cfg.ca_alert_pulse));
    for (int s = 0; s < 2; s++) dimm[s].close_all(cycle, now);
    pulse(cycle + cfg.ca_alert_delay, cfg.ca_alert_pulse);
  endfunction

  protected function void row_slot();
    phy_row_t command[2];
    longint now;
    bit hit;
    command[0] = vif.row[0];
    command[1] = vif.row[1];
    if (command[0].op == ROW_NOP && command[1].op == ROW_NOP) return;

    now = cycle * 8;
    hit = 0;
    if (now >= block_until) begin
      for (int s = 0; s < 2; s++) begin
        if (command[s].op != ROW_NOP && dimm[s].ca_pending) begin
          dimm[s].ca_pending = 0;
          hit = 1;
        end
      end
      if (hit) ca_error(now);
    end

    for (int s = 0; s < 2; s++) begin
      if (command[s].op == ROW_NOP) continue;
      if (now < block_until) dimm[s].drop_row(cycle, command[s]);
      else dimm[s].row_cmd(cycle, command[s]);
      if (observer != null) observer.row_command(chan, s, cycle, command[s], now < block_until);
    end
  endfunction

  protected function void col_slot();
    phy_col_t command[2];
    longint now;
    bit hit;
    command[0] = vif.col[0];
    command[1] = vif.col[1];
    if (command[0].op == COL_NOP && command[1].op == COL_NOP) return;

    now = cycle * 8 + 4;
    hit = 0;
    if (now >= block_until) begin
      for (int s = 0; s < 2; s++) begin
        if (command[s].op != COL_NOP && dimm[s].ca_pending) begin
          dimm[s].ca_pending = 0;
          hit = 1;
        end
      end
      if (hit) ca_error(now);
    end

    for (int s = 0; s < 2; s++) begin
      if (command[s].op == COL_NOP) continue;
      if (now < block_until) dimm[s].drop_col(cycle, command[s]);
      else dimm[s].col_cmd(cycle, command[s]);
      if (observer != null) observer.col_command(chan, s, cycle, command[s], now < block_until);
    end
  endfunction

  // One controller cycle, sampled on the falling edge so the controller's outputs have settled
  function void step();
    bit [639:0] data;
    bit valid;
    bit level;

    // Write data belongs to earlier WRs, so it lands before this cycle's commands
    for (int s = 0; s < 2; s++) begin
      if (vif.wrdata_en[s] || dimm[s].wr_queue.size() != 0) begin
        if (dimm[s].wr_data(cycle, vif.wrdata_en[s], vif.wrdata[s])) begin
          crc_errors++;
          pulse(cycle + 1 + cfg.crc_alert_delay, cfg.crc_alert_pulse);
        end
        if (observer != null && vif.wrdata_en[s])
          observer.write_data(chan, s, cycle, dimm[s].last_stored, vif.wrdata[s]);
      end
    end

    row_slot();
    col_slot();

    for (int s = 0; s < 2; s++) begin
      if (dimm[s].read_due(cycle)) begin
        valid = dimm[s].pop_read(cycle, data);
        vif.rddata[s]       = data;
        vif.rddata_valid[s] = valid;
        valid_driven[s]     = valid;
      end else if (valid_driven[s]) begin
        vif.rddata_valid[s] = 1'b0;
        valid_driven[s]     = 0;
      end
      if (cycle * 8 >= dimm[s].ref_alarm) dimm[s].check_refresh(cycle * 8);
    end

    level = stuck_alert;
    for (int i = pulse_start.size() - 1; i >= 0; i--) begin
      if (pulse_end[i] <= cycle) begin
        pulse_start.delete(i);
        pulse_end.delete(i);
      end else if (pulse_start[i] <= cycle) begin
        level = 1;
      end
    end
    if (level && dimm[0].check_enable) alerts.mark(cycle);
    if (level != alert_driven) begin
      if (observer != null) observer.alert(chan, cycle, level);
      vif.alert    = level;
      alert_driven = level;
    end
  endfunction

  task run();
    vif.alert           = 1'b0;
    vif.rddata_valid[0] = 1'b0;
    vif.rddata_valid[1] = 1'b0;
    vif.rddata[0]       = '0;
    vif.rddata[1]       = '0;
    alert_driven        = 0;
    valid_driven        = '{0, 0};
    while (!stop) begin
      @(negedge vif.clk);
      if (stop) break;
      step();
      cycle++;
    end
  endtask

endclass
