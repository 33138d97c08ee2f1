// Data-bus cycle account per group, built from the AXI ports and the PHY

typedef class sf_tb_env;

class sf_bus_account;
  typedef enum int {
    BUS_READ    = 0,
    BUS_WRITE   = 1,
    BUS_TURN    = 2,
    BUS_REFRESH = 3,
    BUS_NONE    = 4,
    BUS_TIMING  = 5
  } bus_cycle_e;

  localparam int Kinds = 6;

  sf_tb_env env;

  // Host requests from AXI acceptance to their RD or WR on the PHY, by group and DRAM address
  sf_axi_txn reads[bit [DramAddrWidth:0]][$];
  sf_axi_txn writes[bit [DramAddrWidth:0]][$];
  int        early[bit [DramAddrWidth:0]];
  int        waiting[2];
  int        waiting_rank[2][4];
  int        waiting_bank[2][4][4];

  // Refresh under way per group and rank: end cycle, and the bank index of a same-bank one
  longint    refresh_start[2][4];
  longint    refresh_end[2][4];
  int        refresh_bank[2][4];

  // Last burst on the data bus, and the idle cycles since it that wait for the next burst
  // to tell turnaround from timing
  int        last_dir[2];
  int        last_rank[2];
  int        pending[2];

  // Account since the last clear
  longint    start;
  longint    cycles;
  longint    count[2][Kinds];
  int        batches[2];
  int        batch_bursts[2];
  int        batch_max[2];
  int        batch_now[2];
  bit        in_batch[2];
  int        other_rd[2];
  int        other_wr[2];

  bit          running;
  timing_cfg_t timing;

  function new(sf_tb_env env);
    this.env = env;
    foreach (last_dir[g]) last_dir[g] = -1;
    foreach (refresh_end[g, r]) refresh_end[g][r] = -1;
    foreach (refresh_start[g, r]) refresh_start[g][r] = -1;
    clear();
  endfunction

  static function string kind_name(int kind);
    case (kind)
      BUS_READ:    return "read bursts";
      BUS_WRITE:   return "write bursts";
      BUS_TURN:    return "turnaround";
      BUS_REFRESH: return "refresh";
      BUS_NONE:    return "no eligible request";
      default:     return "waiting on timing";
    endcase
  endfunction

  function void clear();
    start  = (env != null && env.sys != null) ? env.now() : 0;
    if (env != null) timing = env.tm.to_regs();
    cycles = 0;
    foreach (count[g, k]) count[g][k] = 0;
    foreach (pending[g]) begin
      pending[g]      = 0;
      batches[g]      = 0;
      batch_bursts[g] = 0;
      batch_max[g]    = 0;
      batch_now[g]    = 0;
      in_batch[g]     = 0;
      other_rd[g]     = 0;
      other_wr[g]     = 0;
    end
  endfunction

  // A reset loses every request in flight
  function void flush();
    reads.delete();
    writes.delete();
    early.delete();
    foreach (waiting[g]) waiting[g] = 0;
    foreach (waiting_rank[g, r]) waiting_rank[g][r] = 0;
    foreach (waiting_bank[g, r, b]) waiting_bank[g][r][b] = 0;
    foreach (refresh_end[g, r]) refresh_end[g][r] = -1;
    foreach (last_dir[g]) last_dir[g] = -1;
    foreach (pending[g]) pending[g] = 0;
  endfunction

  local function bit [DramAddrWidth:0] key(bit group, dram_addr_t addr);
    return {group, addr};
  endfunction

  local function void count_waiting(sf_axi_txn t, int delta);
    waiting[t.group] += delta;
    waiting_rank[t.group][t.dram.rank] += delta;
    waiting_bank[t.group][t.dram.rank][t.dram.bank] += delta;
  endfunction

  // AR or AW handshake of a transfer that goes to a group
  function void accepted(sf_axi_txn t);
    if (!t.legal || !t.in_range) return;
    if (t.write) writes[key(t.group, t.dram)].push_back(t);
    else reads[key(t.group, t.dram)].push_back(t);
    t.bus_waiting = 1;
    count_waiting(t, 1);
  endfunction

  // A response ends the wait of a request whose command the account has not matched. That
  // happens when two reads of a line issue out of order, so the other read's RD is still due.
  function void answered(sf_axi_txn t);
    bit [DramAddrWidth:0] k;
    if (!t.bus_waiting) return;
    k = key(t.group, t.dram);
    if (!t.write) early[k] = early.exists(k) ? early[k] + 1 : 1;
    if (t.write && writes.exists(k)) begin
      foreach (writes[k][i]) if (writes[k][i] == t) begin writes[k].delete(i); break; end
    end
    if (!t.write && reads.exists(k)) begin
      foreach (reads[k][i]) if (reads[k][i] == t) begin reads[k].delete(i); break; end
    end
    t.bus_waiting = 0;
    count_waiting(t, -1);
  endfunction

  // The oldest host request of the line leaves its wait. A command with none is maintenance.
  local function bit command_seen(bit write, bit group, dram_addr_t addr);
    bit [DramAddrWidth:0] k;
    sf_axi_txn t;
    k = key(group, addr);
    if (write) begin
      if (!writes.exists(k) || writes[k].size() == 0) return 0;
      t = writes[k].pop_front();
      if (writes[k].size() == 0) writes.delete(k);
    end else begin
      if ((!reads.exists(k) || reads[k].size() == 0) && early.exists(k)) begin
        if (--early[k] == 0) early.delete(k);
        return 1;
      end
      if (!reads.exists(k) || reads[k].size() == 0) return 0;
      t = reads[k].pop_front();
      if (reads[k].size() == 0) reads.delete(k);
    end
    t.bus_waiting = 0;
    count_waiting(t, -1);
    return 1;
  endfunction

  function int reference_channel();
    for (int c = 0; c < 5; c++) if (env.in_service[c] && !env.killed[c]) return c;
    return 0;
  endfunction

  // Every waiting request of the group is for banks that a refresh has closed
  local function bit refresh_only(int g, longint now);
    int blocked;
    blocked = 0;
    for (int r = 0; r < 4; r++) begin
      if (waiting_rank[g][r] == 0) continue;
      if (refresh_end[g][r] < now) return 0;
      if (refresh_bank[g][r] < 0) blocked += waiting_rank[g][r];
      else blocked += waiting_bank[g][r][refresh_bank[g][r]];
    end
    return blocked == waiting[g];
  endfunction

  local function void burst(int g, int dir, int rank);
    bit changed;
    changed = (last_dir[g] >= 0) && (dir != last_dir[g] || rank != last_rank[g]);
    count[g][changed ? BUS_TURN : BUS_TIMING] += pending[g];
    pending[g] = 0;
    count[g][dir == 0 ? BUS_READ : BUS_WRITE]++;

    // Write phases between read phases, those that start in the window
    if (dir == 1) begin
      if (last_dir[g] != 1) begin
        batches[g]++;
        batch_now[g] = 0;
        in_batch[g]  = 1;
      end
      if (in_batch[g]) begin
        batch_now[g]++;
        batch_bursts[g]++;
        if (batch_now[g] > batch_max[g]) batch_max[g] = batch_now[g];
      end
    end
    last_dir[g]  = dir;
    last_rank[g] = rank;
  endfunction

  // One cycle, sampled just after the rising edge when this cycle's commands are on the PHY
  function void sample();
    int          c;
    longint      now;
    phy_row_t    row;
    phy_col_t    col;
    dram_addr_t  addr;
    now = env.now();
    c   = reference_channel();
    cycles++;
    for (int g = 0; g < 2; g++) begin
      row = env.phy_vif[c].row[g];
      col = env.phy_vif[c].col[g];

      // Refresh windows
      if (row.op inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB, ROW_RFMSB}) refresh_start[g][row.rank] = now;
      case (row.op)
        ROW_REFAB: begin refresh_end[g][row.rank] = now + longint'(timing.rfc1); refresh_bank[g][row.rank] = -1; end
        ROW_RFMAB: begin refresh_end[g][row.rank] = now + longint'(timing.rfm); refresh_bank[g][row.rank] = -1; end
        ROW_REFSB: begin refresh_end[g][row.rank] = now + longint'(timing.rfcsb); refresh_bank[g][row.rank] = int'(row.bank); end
        ROW_RFMSB: begin refresh_end[g][row.rank] = now + longint'(timing.rfmsb); refresh_bank[g][row.rank] = int'(row.bank); end
        default: ;
      endcase

      // A RD or WR ends a host request's wait and fixes the cycle of its burst on the DRAM
      // data bus. The bursts are counted here and not at the PHY data ports, because rd_lat and
      // wrdata_lat differ, so read and write data can be on the ports in the same cycle while
      // the DRAM sends them in different ones.
      if (col.op == COL_RD || col.op == COL_WR) begin
        addr      = '0;
        addr.rank = col.rank;
        addr.bg   = col.bg;
        addr.bank = col.bank;
        addr.col  = col.col;
        addr.row  = RowWidth'(env.phy[c].dimm[g].bank_row[col.rank][col.bg][col.bank]);
        if (!command_seen(col.op == COL_WR, 1'(g), addr)) begin
          if (col.op == COL_WR) other_wr[g]++;
          else other_rd[g]++;
        end
        burst(g, (col.op == COL_WR) ? 1 : 0, int'(col.rank));
        continue;
      end
      if (waiting[g] == 0) count[g][BUS_NONE]++;
      else if (refresh_only(g, now)) count[g][BUS_REFRESH]++;
      else pending[g]++;
    end
  endfunction

  task run();
    if (running) return;
    running = 1;
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n) sample();
      end
    join_none
  endtask

  // Idle cycles still waiting for the next burst count as timing
  function longint figure(int g, int kind);
    return count[g][kind] + ((kind == BUS_TIMING) ? longint'(pending[g]) : 0);
  endfunction

  function real busy_share(int g);
    return (cycles > 0) ? real'(count[g][BUS_READ] + count[g][BUS_WRITE]) / real'(cycles) : 0.0;
  endfunction

  function real mean_batch(int g);
    return (batches[g] > 0) ? real'(batch_bursts[g]) / real'(batches[g]) : 0.0;
  endfunction

  function real pairs_per_1000(int g);
    return (cycles > 0) ? 1000.0 * real'(batches[g]) / real'(cycles) : 0.0;
  endfunction

  // One line per group; the six categories must add up to the cycles since the clear
  function void report(string what);
    for (int g = 0; g < 2; g++) begin
      string  line;
      longint total;
      total = 0;
      line  = "";
      for (int k = 0; k < Kinds; k++) begin
        total += figure(g, k);
        line = {line, $sformatf("%s%s %0d (%0.1f%%)", (k == 0) ? "" : ", ", kind_name(k), figure(g, k),
                                (cycles > 0) ? 100.0 * real'(figure(g, k)) / real'(cycles) : 0.0)};
      end
      $display("%s, group %0d cycle account over %0d cycles: %s; %0d RDs and %0d WRs of no host request",
               what, g, cycles, line, other_rd[g], other_wr[g]);
      if (total != cycles)
        sf_tb_report::error($sformatf("%s: group %0d cycle account adds up to %0d of %0d cycles", what, g, total,
                                      cycles));
    end
  endfunction

  // Write phases between read phases, for the write-back batching figures
  function void report_batches(string what);
    for (int g = 0; g < 2; g++)
      $display("%s, group %0d write batches: %0d, mean %0.1f and longest %0d bursts, %0.2f turnaround pairs per 1,000 cycles, data bus %0.1f%% busy",
               what, g, batches[g], mean_batch(g), batch_max[g], pairs_per_1000(g), 100.0 * busy_share(g));
  endfunction
endclass
