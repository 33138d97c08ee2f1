// One DDR5 subchannel: bank and power state, timing checks in DRAM clocks, data and faults

// Content of lines that hold no stored burst, when a test starts from initialized memory
virtual class sf_line_fill;
  pure virtual function bit [639:0] burst(int chan, int sub, bit [31:0] addr);
endclass

class sf_dimm_write;
  longint     due;
  bit [31:0]  addr;
  bit         keep;
  bit         crc_error;
  bit         arrived;
  bit [639:0] data;
endclass

class sf_dimm_read;
  longint       due;
  bit           mrr;
  bit [31:0]    addr;
  bit [639:0]   data;
  sf_dimm_write after;
endclass

// Cycles in which an alert of a channel in service was high, shared by all channels
class sf_alert_record;
  bit high[longint];

  function void mark(longint cycle);
    high[cycle] = 1;
  endfunction

  function bit any_between(longint first, longint last);
    for (longint k = first; k <= last; k++) if (high.exists(k)) return 1;
    return 0;
  endfunction
endclass

typedef struct {
  int window;
  int epoch;
  int count;
} sf_row_count_t;

class sf_dimm_model;

  localparam int Ranks  = 4;
  localparam int Groups = 8;
  localparam int Banks  = 4;

  localparam int PowerActive      = 0;
  localparam int PowerDown        = 1;
  localparam int PowerSelfRefresh = 2;

  int            chan;
  int            sub;
  sf_dimm_cfg    cfg;
  sf_dram_timing tm;
  sf_alert_record alerts;

  // Results
  int    violations;
  string errors[$];
  int    ref_count[4];
  int    max_raa;
  int    max_row_acts_in_window;
  int    raa_violations;
  int    hot_row_violations;
  int    rfm_count[4];
  int    max_ref_owed;
  int    dropped;
  bit [639:0] mem[bit [31:0]];

  // Lines without a stored burst read as zero, or as the fill's burst when a test sets one.
  // With a fill, a burst equal to the fill's is not kept, so a walk over the whole population
  // leaves memory as small as the lines the hosts wrote.
  sf_line_fill fill;

  // Lines of a DIMM fitted while a fill is set hold garbage until their first write
  protected bit          fresh[];
  protected int unsigned fresh_seed;

  // Commands executed since the DIMM was fitted: row ops per rank, and MRW and MRR per
  // {MRR, rank, mode register, value} (value zero for MRR)
  int    row_received[4][16];
  int    mr_received[bit [18:0]];

  // Write data of the last wr_data() call went into memory
  bit    last_stored;

  // PRE, PRESB and PREAB to a bank whose REFsb or RFMsb time still runs count as violations
  bit    pre_refresh_check;

  // RD and WR commands taken per burst address since the last clear_accesses(), and the read
  // addresses in order, kept only while track_accesses is set
  bit         track_accesses;
  int         rd_count[bit [31:0]];
  int         wr_count[bit [31:0]];
  bit [31:0]  rd_order[$];

  // Faults
  int        dev_kind[10];
  bit [7:0]  dev_pattern[10];
  int        dead_kind;
  bit [31:0] other_lines[$];
  int        near_reads;
  int        far_reads;
  bit        ca_pending;
  bit        crc_pending;

  // Cleared while the channel is out of service, so nothing it receives is flagged
  bit        check_enable = 1;

  // Set when a CA-parity block closed our banks alone; the bank check clears it
  bit        diverged;
  longint    diverged_cycle;

  // Bank state
  bit     bank_open [Ranks][Groups][Banks];
  int     bank_row  [Ranks][Groups][Banks];
  longint t_act     [Ranks][Groups][Banks];
  longint t_pre     [Ranks][Groups][Banks];
  longint t_rd      [Ranks][Groups][Banks];
  longint t_wr      [Ranks][Groups][Banks];
  int     raa       [Ranks][Groups][Banks];
  int     epoch     [Ranks][Groups][Banks];

  // Rank state
  int     power      [Ranks];
  bit     mr_written [Ranks];
  bit [7:0] mode_reg [Ranks][256];
  longint t_act_bg   [Ranks][Groups];
  longint t_rd_bg    [Ranks][Groups];
  longint t_wr_bg    [Ranks][Groups];
  longint t_cas_rank [Ranks];
  longint faw_ring   [Ranks][4];
  int     faw_pos    [Ranks];
  longint t_pre_rank [Ranks];
  longint t_refab    [Ranks];
  longint t_rfmab    [Ranks];
  longint t_refsb    [Ranks][Banks];
  longint t_refsb_any[Ranks];
  longint t_rfmsb    [Ranks][Banks];
  longint t_pde      [Ranks];
  longint t_sre      [Ranks];
  longint t_pdx      [Ranks];
  longint t_srx      [Ranks];
  longint t_mrw      [Ranks];
  longint t_mrr      [Ranks];
  longint t_rd_any;

  // Refresh count per rank from its first refresh or last SRX, received per bank index
  bit     ref_on       [Ranks];
  longint ref_start    [Ranks];
  longint ref_received [Ranks][Banks];
  longint ref_alarm;

  // Refresh window of each rank, in REFsb units (a REFab counts one per bank index). The
  // controller counts a refresh when it retires, cfg.window_delay cycles after it arrived, and
  // never counts one that a retry returns. A retried refresh runs twice on the channels that
  // executed it, so we hold each refresh until then and drop it if any alert was high.
  longint window_settled[Ranks];
  longint window_arrival[Ranks][$];
  int     window_units  [Ranks][$];

  // Data bus: last four bursts
  longint burst_start[4];
  int     burst_rank [4];
  bit     burst_write[4];
  int     burst_pos;

  // Row activation counts since the bank's last RFM, within a refresh window, and the
  // largest such count each row has reached
  sf_row_count_t row_acts[int unsigned];
  int            row_peak[int unsigned];

  // Data in flight
  sf_dimm_write wr_queue[$];
  sf_dimm_read  rd_queue[$];
  sf_dimm_write pending_wr[bit [31:0]];
  bit [31:0]    last_wr_addr;
  bit           any_write;

  // Command being checked, for messages
  protected longint   cur_clk;
  protected bit       cur_is_row;
  protected phy_row_t cur_row;
  protected phy_col_t cur_col;

  // Hash of every open row and power state, kept up to date so channels compare cheaply
  longint unsigned state_hash;
  protected string state_text;
  protected bit    state_dirty;

  function new(int chan, int sub, sf_dimm_cfg cfg, sf_dram_timing tm);
    this.chan = chan;
    this.sub  = sub;
    this.cfg  = cfg;
    this.tm   = tm;
    clear_faults();
    replace();
  endfunction

  // Fresh DIMM: memory, mode registers, bank, power and timing state all cleared. With
  // keep_memory the new DIMM starts with the old one's content, like a stale DIMM put back.
  function void replace(bit keep_memory = 0);
    if (!keep_memory) mem.delete();
    fresh.delete();
    if (fill != null) scramble();
    clear_accesses();
    mr_received.delete();
    foreach (row_received[r, op]) row_received[r][op] = 0;
    row_acts.delete();
    row_peak.delete();
    wr_queue.delete();
    rd_queue.delete();
    pending_wr.delete();
    any_write = 0;
    foreach (bank_open[r, g, b]) begin
      bank_open[r][g][b] = 0;
      bank_row[r][g][b]  = 0;
      t_act[r][g][b]     = NeverClk;
      t_pre[r][g][b]     = NeverClk;
      t_rd[r][g][b]      = NeverClk;
      t_wr[r][g][b]      = NeverClk;
      raa[r][g][b]       = 0;
      epoch[r][g][b]     = 0;
    end
    for (int r = 0; r < Ranks; r++) begin
      power[r]       = PowerActive;
      mr_written[r]  = 0;
      t_cas_rank[r]  = NeverClk;
      faw_pos[r]     = 0;
      t_pre_rank[r]  = NeverClk;
      t_refab[r]     = NeverClk;
      t_rfmab[r]     = NeverClk;
      t_refsb_any[r] = NeverClk;
      t_pde[r]       = NeverClk;
      t_sre[r]       = NeverClk;
      t_pdx[r]       = NeverClk;
      t_srx[r]       = NeverClk;
      t_mrw[r]       = NeverClk;
      t_mrr[r]       = NeverClk;
      ref_on[r]       = 0;
      ref_start[r]    = 0;
      window_settled[r] = 0;
      window_arrival[r].delete();
      window_units[r].delete();
      for (int a = 0; a < 256; a++) mode_reg[r][a] = 8'h00;
      for (int g = 0; g < Groups; g++) begin
        t_act_bg[r][g] = NeverClk;
        t_rd_bg[r][g]  = NeverClk;
        t_wr_bg[r][g]  = NeverClk;
      end
      for (int i = 0; i < 4; i++) faw_ring[r][i] = NeverClk;
      for (int b = 0; b < Banks; b++) begin
        t_refsb[r][b]     = NeverClk;
        t_rfmsb[r][b]     = NeverClk;
        ref_received[r][b] = 0;
      end
    end
    for (int i = 0; i < 4; i++) begin
      burst_start[i] = NeverClk;
      burst_rank[i]  = 0;
      burst_write[i] = 0;
    end
    burst_pos   = 0;
    t_rd_any    = NeverClk;
    ref_alarm   = 64'h7fff_ffff_ffff_ffff;
    diverged    = 0;
    state_hash  = 0;
    state_dirty = 1;
  endfunction

  // The controller forgets its refresh debt and RAA counts in reset and stops driving write
  // data, so we restart those counts and give up on writes still waiting for data.
  // Banks, memory and mode registers stay, as in a real DIMM.
  function void controller_reset();
    foreach (raa[r, g, b]) raa[r][g][b] = 0;
    for (int r = 0; r < Ranks; r++) begin
      ref_on[r]       = 0;
      window_settled[r] = 0;
      window_arrival[r].delete();
      window_units[r].delete();
    end
    row_acts.delete();
    foreach (wr_queue[i]) begin
      wr_queue[i].arrived = 1;
      wr_queue[i].data    = peek(wr_queue[i].addr);
    end
    wr_queue.delete();
    pending_wr.delete();
    ref_update_alarm();
  endfunction

  // ---------------------------------------------------------------------------
  // Fault hooks
  // ---------------------------------------------------------------------------

  function void set_device_fault(int dev, int kind, bit [7:0] pattern);
    dev_kind[dev]    = kind;
    dev_pattern[dev] = pattern;
  endfunction

  function void clear_faults();
    for (int d = 0; d < 10; d++) begin
      dev_kind[d]    = 0;
      dev_pattern[d] = 8'h00;
    end
    dead_kind   = 0;
    ca_pending  = 0;
    crc_pending = 0;
  endfunction

  function void set_dead(int kind);
    dead_kind = kind;
    other_lines.delete();
    if (kind == 6) foreach (mem[addr]) other_lines.push_back(addr);
  endfunction

  function void inject_ca_parity();
    ca_pending = 1;
  endfunction

  function void inject_write_crc();
    crc_pending = 1;
  endfunction

  function bit [639:0] peek(bit [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    if (fill == null) return '0;
    if (fresh.size() != 0 && fresh[dense_index(addr)]) return garbage(addr);
    return fill.burst(chan, sub, addr);
  endfunction

  function void poke(bit [31:0] addr, bit [639:0] burst);
    if (dead_kind == 6 && !mem.exists(addr)) other_lines.push_back(addr);
    if (fill == null) begin
      mem[addr] = burst;
      return;
    end
    if (fresh.size() != 0) fresh[dense_index(addr)] = 0;
    if (burst == fill.burst(chan, sub, addr)) mem.delete(addr);
    else mem[addr] = burst;
  endfunction

  // ---------------------------------------------------------------------------
  // Initialized memory
  // ---------------------------------------------------------------------------

  // Line index over the population: rank, bg, bank, row, col, col lowest
  protected function longint dense_index(bit [31:0] addr);
    dram_addr_t a;
    longint     index;
    a     = dram_addr_t'(addr);
    index = longint'(a.rank);
    index = (index << cfg.bg_log2) | longint'(a.bg & ((1 << cfg.bg_log2) - 1));
    index = (index << cfg.bank_log2) | longint'(a.bank & ((1 << cfg.bank_log2) - 1));
    index = (index << cfg.row_bits) | longint'(a.row & ((1 << cfg.row_bits) - 1));
    index = (index << ColWidth) | longint'(a.col);
    return index;
  endfunction

  // Every line not kept from the old DIMM holds garbage until written. The flags are one byte
  // per line, so this is meant for small populations.
  function void scramble();
    longint lines;
    lines = longint'(cfg.ranks()) << (cfg.bg_log2 + cfg.bank_log2 + cfg.row_bits + ColWidth);
    if (lines > (64'd1 << 26)) begin
      $fatal(1, "DIMM ch%0d%s: %0d lines are too many to scramble", chan, sub ? "B" : "A", lines);
    end
    fresh = new[lines];
    foreach (fresh[i]) fresh[i] = 1;
    foreach (mem[addr]) fresh[dense_index(addr)] = 0;
    fresh_seed = $urandom;
  endfunction

  // Fixed random burst of one line (xorshift over the address)
  protected function bit [639:0] garbage(bit [31:0] addr);
    bit [639:0] burst;
    bit [31:0]  x;
    x = addr ^ fresh_seed;
    if (x == 0) x = 32'h9e37_79b9;
    for (int i = 0; i < 20; i++) begin
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      burst[32 * i +: 32] = x;
    end
    return burst;
  endfunction

  // Stored cells of one device flipped: pattern bits 3:0 on even beats and 7:4 on odd beats
  function void corrupt_device(bit [31:0] addr, int dev, bit [7:0] pattern);
    bit [639:0] burst;
    burst = peek(addr);
    for (int beat = 0; beat < 16; beat++)
      burst[40*beat + 4*dev +: 4] ^= beat[0] ? pattern[7:4] : pattern[3:0];
    poke(addr, burst);
  endfunction

  function void clear_accesses();
    rd_count.delete();
    wr_count.delete();
    rd_order.delete();
  endfunction

  function int reads_at(bit [31:0] addr);
    return rd_count.exists(addr) ? rd_count[addr] : 0;
  endfunction

  function int writes_at(bit [31:0] addr);
    return wr_count.exists(addr) ? wr_count[addr] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------

  protected function string describe();
    if (cur_is_row ? cur_row.op == ROW_NOP : cur_col.op == COL_NOP) return "(no command)";
    if (cur_is_row) begin
      return $sformatf("%s r%0d bg%0d b%0d row %0h", cur_row.op.name(), cur_row.rank, cur_row.bg,
                       cur_row.bank, cur_row.row);
    end
    return $sformatf("%s%s r%0d bg%0d b%0d col %0d mr %0h", cur_col.op.name(), cur_col.ap ? "A" : "",
                     cur_col.rank, cur_col.bg, cur_col.bank, cur_col.col, cur_col.mr_addr);
  endfunction

  function void violate(string text);
    string line;
    if (!check_enable) return;
    line = $sformatf("DIMM ch%0d%s cycle %0d clock %0d: %s: %s", chan, sub ? "B" : "A", cur_clk >>> 3,
                     cur_clk, describe(), text);
    violations++;
    errors.push_back(line);
    if (violations <= cfg.print_limit) $display("%s", line);
  endfunction

  protected function void gap_violation(string name, longint seen, int needed);
    violate($sformatf("%s: %0d clocks, needs %0d", name, seen, needed));
  endfunction

  // Spacing check from an earlier command time, in DRAM clocks
  `define SF_DIMM_GAP(SINCE, NEED, NAME) \
    if (now - (SINCE) < longint'(NEED)) gap_violation(NAME, now - (SINCE), NEED);

  protected static function longint unsigned mix(longint unsigned x);
    x += 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // Closed banks and active ranks add nothing, so a fresh DIMM hashes to zero
  protected function longint unsigned bank_term(int r, int g, int b);
    if (!bank_open[r][g][b]) return 0;
    return mix({32'h0000_0001, 1'b0, r[1:0], g[2:0], b[1:0], bank_row[r][g][b][17:0], 6'd0});
  endfunction

  protected function void set_bank(int r, int g, int b, bit open, int row);
    state_hash ^= bank_term(r, g, b);
    bank_open[r][g][b] = open;
    if (open) bank_row[r][g][b] = row;
    state_hash ^= bank_term(r, g, b);
    state_dirty = 1;
  endfunction

  protected function void set_power(int r, int state);
    if (power[r] != PowerActive) state_hash ^= mix({32'h0000_0002, 28'(r), 4'(power[r])});
    power[r] = state;
    if (power[r] != PowerActive) state_hash ^= mix({32'h0000_0002, 28'(r), 4'(power[r])});
    state_dirty = 1;
  endfunction

  // Compact text of every bank and power state, for the cross-channel comparison
  function string bank_state_string();
    if (state_dirty) begin
      state_text = "";
      for (int r = 0; r < cfg.ranks(); r++) begin
        state_text = {state_text, $sformatf("r%0d%s:", r, power[r] == PowerDown ? "P" :
                                            power[r] == PowerSelfRefresh ? "S" : "")};
        for (int g = 0; g < cfg.bank_groups(); g++) begin
          for (int b = 0; b < cfg.banks(); b++) begin
            state_text = {state_text, bank_open[r][g][b] ? $sformatf("%0h,", bank_row[r][g][b]) : "-,"};
          end
        end
        state_text = {state_text, " "};
      end
      state_dirty = 0;
    end
    return state_text;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks shared by every command
  // ---------------------------------------------------------------------------

  protected function bit target_ok(int r, int g, int b);
    if (r >= cfg.ranks()) begin
      violate("rank not populated");
      return 0;
    end
    if (g >= cfg.bank_groups() || b >= cfg.banks()) begin
      violate("bank group or bank outside the population");
      return 0;
    end
    return 1;
  endfunction

  protected function void init_check(int r);
    if (!mr_written[r]) violate("rank used before its first MRW");
  endfunction

  // Power state, exit and refresh windows of the rank, and tMRD for non-MR commands
  protected function void rank_checks(longint now, int r, bit mr_command, bit exit_command);
    if (!exit_command && power[r] == PowerDown) violate("command to a rank in power-down");
    if (!exit_command && power[r] == PowerSelfRefresh) violate("command to a rank in self-refresh");
    `SF_DIMM_GAP(t_refab[r], tm.tRFC1, "tRFC1 after REFab")
    `SF_DIMM_GAP(t_rfmab[r], tm.tRFM, "tRFM after RFMab")
    `SF_DIMM_GAP(t_pdx[r], tm.tXP, "tXP after PDX")
    `SF_DIMM_GAP(t_srx[r], tm.tXS, "tXS after SRX")
    if (!mr_command) begin
      `SF_DIMM_GAP(t_mrw[r], tm.tMRD, "tMRD after MRW")
    end
  endfunction

  // Bank must be closed with its precharge done, as REF, RFM and SRE need
  protected function void idle_check(longint now, int r, int g, int b);
    if (bank_open[r][g][b]) begin
      violate($sformatf("bank bg%0d b%0d open", g, b));
    end else if (now - t_pre[r][g][b] < longint'(tm.tRP)) begin
      violate($sformatf("bank bg%0d b%0d still precharging: %0d clocks after PRE, tRP %0d", g, b,
                        now - t_pre[r][g][b], tm.tRP));
    end
  endfunction

  // A PRE to a closed bank only restarts tRP; after an auto-precharge the later start stands
  protected function void close_bank(longint now, int r, int g, int b);
    if (!bank_open[r][g][b]) begin
      if (t_pre[r][g][b] < now) t_pre[r][g][b] = now;
      return;
    end
    `SF_DIMM_GAP(t_act[r][g][b], tm.tRAS, "tRAS after ACT")
    `SF_DIMM_GAP(t_rd[r][g][b], tm.tRTP, "tRTP after RD")
    `SF_DIMM_GAP(t_wr[r][g][b], tm.CWL + 8 + tm.tWR, "CWL + 8 + tWR after WR")
    set_bank(r, g, b, 0, 0);
    t_pre[r][g][b] = now;
  endfunction

  protected function void raa_add(int r, int g, int b, int delta);
    int value;
    value = raa[r][g][b] + delta;
    if (value < 0) value = 0;
    raa[r][g][b] = value;
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh interval
  // ---------------------------------------------------------------------------

  // Intervals since the rank's first refresh, minus the refreshes of this bank index received
  // after it, must stay at or below postpone_max + 1. This is the first clock where it would not.
  protected function longint ref_deadline(int r, int b);
    return ref_start[r] + (longint'(cfg.postpone_max) + 1 + ref_received[r][b]) * longint'(tm.tREFI);
  endfunction

  protected function void ref_update_alarm();
    longint deadline;
    ref_alarm = 64'h7fff_ffff_ffff_ffff;
    for (int r = 0; r < Ranks; r++) begin
      if (!ref_on[r] || power[r] == PowerSelfRefresh) continue;
      for (int b = 0; b < cfg.banks(); b++) begin
        deadline = ref_deadline(r, b);
        if (deadline < ref_alarm) ref_alarm = deadline;
      end
    end
  endfunction

  // Called once the clock reaches ref_alarm; each miss is reported once per interval
  function void check_refresh(longint now);
    cur_clk    = now;
    cur_is_row = 1;
    cur_row    = '0;
    for (int r = 0; r < Ranks; r++) begin
      string late;
      if (!ref_on[r] || power[r] == PowerSelfRefresh) continue;
      late = "";
      for (int b = 0; b < cfg.banks(); b++) begin
        if (now >= ref_deadline(r, b)) begin
          late = {late, $sformatf(" %0d", b)};
          ref_received[r][b]++;
        end
      end
      if (late != "") begin
        violate($sformatf("rank %0d owes more than postpone_max + 1 = %0d refreshes, bank index%s", r,
                          cfg.postpone_max + 1, late));
      end
    end
    ref_update_alarm();
  endfunction

  protected function void refresh_banks(longint now, int r, int only_bank, int decrement);
    longint owed;
    int     units;
    units = 0;
    if (!ref_on[r]) begin
      ref_on[r]    = 1;
      ref_start[r] = now;
      for (int b = 0; b < Banks; b++) ref_received[r][b] = 0;
    end
    for (int b = 0; b < cfg.banks(); b++) begin
      if (only_bank >= 0 && b != only_bank) continue;

      // Count just before this refresh, the first refresh of the rank not counted as received
      owed = (now - ref_start[r]) / longint'(tm.tREFI) - ref_received[r][b] + 1;
      if (check_enable && ref_received[r][b] > 0 && owed > longint'(max_ref_owed)) max_ref_owed = int'(owed);
      ref_received[r][b]++;
      units++;
      for (int g = 0; g < cfg.bank_groups(); g++) raa_add(r, g, b, -decrement);
    end
    window_arrival[r].push_back(now);
    window_units[r].push_back(units);
    ref_update_alarm();
  endfunction

  // Same rule as the replay check: an alert from issue up to the cycle before retirement
  // means the retry returns the refresh
  protected function bit refresh_final(longint arrival);
    longint cycle;
    if (alerts == null || cfg.window_delay <= 0) return 1;
    cycle = arrival >>> 3;
    return !alerts.any_between(cycle, cycle + longint'(cfg.window_delay) - 1);
  endfunction

  protected function int window_index(int r, longint now);
    while (window_arrival[r].size() != 0 && window_arrival[r][0] + 8 * longint'(cfg.window_delay) < now) begin
      longint arrival;
      int     units;
      arrival = window_arrival[r].pop_front();
      units   = window_units[r].pop_front();
      if (refresh_final(arrival)) window_settled[r] += units;
    end
    if (cfg.window_refs <= 0) return 0;
    return int'(window_settled[r] / (longint'(cfg.window_refs) * cfg.banks()));
  endfunction

  protected function void rfm_banks(int r, int only_bank);
    rfm_count[r]++;
    for (int g = 0; g < cfg.bank_groups(); g++) begin
      for (int b = 0; b < cfg.banks(); b++) begin
        if (only_bank >= 0 && b != only_bank) continue;
        raa_add(r, g, b, -cfg.raa_imt);
        epoch[r][g][b]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Row slot
  // ---------------------------------------------------------------------------

  function void row_cmd(longint cycle, phy_row_t c);
    longint now;
    int r, g, b;
    now        = cycle * 8;
    cur_clk    = now;
    cur_is_row = 1;
    cur_row    = c;
    r          = int'(c.rank);
    g          = int'(c.bg);
    b          = int'(c.bank);

    // bg and bank are don't-care where the command does not name them
    case (c.op)
      ROW_ACT, ROW_PRE: if (!target_ok(r, g, b)) return;
      ROW_PRESB, ROW_REFSB, ROW_RFMSB: if (!target_ok(r, 0, b)) return;
      default: if (!target_ok(r, 0, 0)) return;
    endcase
    row_received[r][int'(c.op)]++;

    case (c.op)
      ROW_ACT: do_act(now, r, g, b, int'(c.row));

      ROW_PRE, ROW_PRESB, ROW_PREAB: begin
        rank_checks(now, r, 0, 0);
        `SF_DIMM_GAP(t_pre_rank[r], tm.tPPD, "tPPD after PRE")
        t_pre_rank[r] = now;
        if (pre_refresh_check) begin
          for (int bi = 0; bi < cfg.banks(); bi++) begin
            if (c.op != ROW_PREAB && bi != b) continue;
            `SF_DIMM_GAP(t_refsb[r][bi], tm.tRFCsb, "tRFCsb after REFsb")
            `SF_DIMM_GAP(t_rfmsb[r][bi], tm.tRFMsb, "tRFMsb after RFMsb")
          end
        end
        for (int gi = 0; gi < cfg.bank_groups(); gi++) begin
          for (int bi = 0; bi < cfg.banks(); bi++) begin
            if (c.op == ROW_PRE && (gi != g || bi != b)) continue;
            if (c.op == ROW_PRESB && bi != b) continue;
            close_bank(now, r, gi, bi);
          end
        end
      end

      ROW_REFAB, ROW_RFMAB: begin
        init_check(r);
        rank_checks(now, r, 0, 0);
        for (int gi = 0; gi < cfg.bank_groups(); gi++) begin
          for (int bi = 0; bi < cfg.banks(); bi++) idle_check(now, r, gi, bi);
        end
        if (c.op == ROW_REFAB) begin
          t_refab[r] = now;
          ref_count[r]++;
          refresh_banks(now, r, -1, cfg.raa_ref_dec);
        end else begin
          t_rfmab[r] = now;
          rfm_banks(r, -1);
        end
      end

      ROW_REFSB, ROW_RFMSB: begin
        init_check(r);
        rank_checks(now, r, 0, 0);
        for (int gi = 0; gi < cfg.bank_groups(); gi++) idle_check(now, r, gi, b);
        if (c.op == ROW_REFSB) begin
          `SF_DIMM_GAP(t_refsb_any[r], tm.tREFSBRD, "tREFSBRD after REFsb")
          t_refsb[r][b]  = now;
          t_refsb_any[r] = now;
          ref_count[r]++;
          refresh_banks(now, r, b, cfg.raa_ref_dec);
        end else begin
          t_rfmsb[r][b] = now;
          rfm_banks(r, b);
        end
      end

      ROW_PDE, ROW_SRE: begin
        init_check(r);
        rank_checks(now, r, 0, 0);
        if (c.op == ROW_SRE) begin
          for (int gi = 0; gi < cfg.bank_groups(); gi++) begin
            for (int bi = 0; bi < cfg.banks(); bi++) idle_check(now, r, gi, bi);
          end
        end
        if (power[r] != PowerActive) begin
          // rank_checks has flagged it already
        end else if (c.op == ROW_PDE) begin
          set_power(r, PowerDown);
          t_pde[r] = now;
        end else begin
          set_power(r, PowerSelfRefresh);
          t_sre[r] = now;
          ref_update_alarm();
        end
      end

      ROW_PDX: begin
        rank_checks(now, r, 0, 1);
        if (power[r] != PowerDown) begin
          violate("PDX to a rank not in power-down");
        end else begin
          `SF_DIMM_GAP(t_pde[r], tm.tCPDED, "tCPDED after PDE")
          set_power(r, PowerActive);
          t_pdx[r] = now;
        end
      end

      ROW_SRX: begin
        rank_checks(now, r, 0, 1);
        if (power[r] != PowerSelfRefresh) begin
          violate("SRX to a rank not in self-refresh");
        end else begin
          `SF_DIMM_GAP(t_sre[r], tm.tCPDED, "tCPDED after SRE")
          set_power(r, PowerActive);
          t_srx[r] = now;
          if (ref_on[r]) begin
            ref_start[r] = now;
            for (int bi = 0; bi < Banks; bi++) ref_received[r][bi] = 0;
          end
          ref_update_alarm();
        end
      end

      default: violate("undefined row op");
    endcase
  endfunction

  protected function void do_act(longint now, int r, int g, int b, int row);
    longint oldest;
    int unsigned key;
    int window;
    sf_row_count_t entry;

    init_check(r);
    rank_checks(now, r, 0, 0);
    if (row >= (1 << cfg.row_bits)) violate("row outside the population");

    if (bank_open[r][g][b]) violate("ACT to an open bank");
    `SF_DIMM_GAP(t_pre[r][g][b], tm.tRP, "tRP after PRE")
    `SF_DIMM_GAP(t_act[r][g][b], tm.tRC, "tRC after ACT")
    for (int gi = 0; gi < cfg.bank_groups(); gi++) begin
      if (gi == g) begin
        `SF_DIMM_GAP(t_act_bg[r][gi], tm.tRRD_L, "tRRD_L after ACT")
      end else begin
        `SF_DIMM_GAP(t_act_bg[r][gi], tm.tRRD_S, "tRRD_S after ACT")
      end
    end
    oldest = faw_ring[r][faw_pos[r]];
    `SF_DIMM_GAP(oldest, tm.tFAW, "tFAW after the fourth ACT back")
    for (int bi = 0; bi < cfg.banks(); bi++) begin
      if (bi == b) begin
        `SF_DIMM_GAP(t_refsb[r][bi], tm.tRFCsb, "tRFCsb after REFsb")
      end else begin
        `SF_DIMM_GAP(t_refsb[r][bi], tm.tREFSBRD, "tREFSBRD after REFsb")
      end
    end
    `SF_DIMM_GAP(t_rfmsb[r][b], tm.tRFMsb, "tRFMsb after RFMsb")

    set_bank(r, g, b, 1, row);
    t_act[r][g][b]          = now;
    t_act_bg[r][g]          = now;
    faw_ring[r][faw_pos[r]] = now;
    faw_pos[r]              = (faw_pos[r] + 1) % 4;

    raa[r][g][b]++;
    if (raa[r][g][b] > max_raa) max_raa = raa[r][g][b];
    if (cfg.raa_mmt > 0 && raa[r][g][b] > cfg.raa_mmt) begin
      if (check_enable) raa_violations++;
      violate($sformatf("RAA count %0d above the maximum %0d", raa[r][g][b], cfg.raa_mmt));
    end

    key    = {r[1:0], g[2:0], b[1:0], row[17:0]};
    window = window_index(r, now);
    if (row_acts.exists(key)) entry = row_acts[key];
    else entry = '{window: window, epoch: epoch[r][g][b], count: 0};
    if (entry.window != window || entry.epoch != epoch[r][g][b]) begin
      entry.window = window;
      entry.epoch  = epoch[r][g][b];
      entry.count  = 0;
    end
    entry.count++;
    row_acts[key] = entry;
    if (!row_peak.exists(key) || entry.count > row_peak[key]) row_peak[key] = entry.count;
    if (entry.count > max_row_acts_in_window) max_row_acts_in_window = entry.count;
    if (cfg.hot_threshold > 0 && entry.count > cfg.hot_threshold) begin
      if (check_enable) hot_row_violations++;
      violate($sformatf("row activated %0d times since its bank's last RFM or window start, threshold %0d",
                        entry.count, cfg.hot_threshold));
    end
  endfunction

  // Largest count of a row since its bank's last RFM or window start, 0 for a row never activated
  function int row_peak_of(int r, int g, int b, int row);
    int unsigned key;
    key = {r[1:0], g[2:0], b[1:0], row[17:0]};
    return row_peak.exists(key) ? row_peak[key] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Column slot
  // ---------------------------------------------------------------------------

  function void col_cmd(longint cycle, phy_col_t c);
    longint now;
    int r, g, b;
    now        = cycle * 8 + 4;
    cur_clk    = now;
    cur_is_row = 0;
    cur_col    = c;
    r          = int'(c.rank);
    g          = int'(c.bg);
    b          = int'(c.bank);

    case (c.op)
      COL_RD, COL_WR: begin
        if (!target_ok(r, g, b)) begin
          if (c.op == COL_WR) expect_write(cycle, 0, '0);
          else expect_read(cycle, 0, '0);
          return;
        end
        do_cas(cycle, now, r, g, b, c);
      end

      COL_MRW: begin
        if (!target_ok(r, 0, 0)) return;
        rank_checks(now, r, 1, 0);
        `SF_DIMM_GAP(t_mrw[r], tm.tMRW, "tMRW after MRW")
        `SF_DIMM_GAP(t_mrr[r], tm.tMRR, "tMRR after MRR")
        mode_reg[r][c.mr_addr] = c.mr_data;
        mr_written[r]          = 1;
        t_mrw[r]               = now;
        mr_received[{1'b0, r[1:0], c.mr_addr, c.mr_data}]++;
      end

      COL_MRR: begin
        if (!target_ok(r, 0, 0)) begin
          expect_read(cycle, 1, '0);
          return;
        end
        rank_checks(now, r, 1, 0);
        `SF_DIMM_GAP(t_mrw[r], tm.tMRW, "tMRW after MRW")
        `SF_DIMM_GAP(t_mrr[r], tm.tMRR, "tMRR after MRR")
        bus_check(now + tm.CL, r, 0);
        t_mrr[r] = now;
        mr_received[{1'b1, r[1:0], c.mr_addr, 8'h00}]++;
        expect_read(cycle, 1, {24'd0, r[1:0], c.mr_addr});
      end

      default: violate("undefined column op");
    endcase
  endfunction

  protected function void do_cas(longint cycle, longint now, int r, int g, int b, phy_col_t c);
    bit        write;
    bit        open;
    bit [31:0] addr;
    dram_addr_t coordinates;

    write = (c.op == COL_WR);
    rank_checks(now, r, 0, 0);

    open = bank_open[r][g][b];
    if (!open) violate("column command to a closed bank");
    `SF_DIMM_GAP(t_act[r][g][b], tm.tRCD, "tRCD after ACT")

    for (int gi = 0; gi < cfg.bank_groups(); gi++) begin
      if (write) begin
        if (gi == g) begin
          `SF_DIMM_GAP(t_wr_bg[r][gi], tm.tCCD_L_WR, "tCCD_L_WR after WR")
        end else begin
          `SF_DIMM_GAP(t_wr_bg[r][gi], tm.tCCD_S, "tCCD_S after WR")
        end
      end else begin
        if (gi == g) begin
          `SF_DIMM_GAP(t_rd_bg[r][gi], tm.tCCD_L, "tCCD_L after RD")
          `SF_DIMM_GAP(t_wr_bg[r][gi], tm.CWL + 8 + tm.tWTR_L, "CWL + 8 + tWTR_L after WR")
        end else begin
          `SF_DIMM_GAP(t_rd_bg[r][gi], tm.tCCD_S, "tCCD_S after RD")
          `SF_DIMM_GAP(t_wr_bg[r][gi], tm.CWL + 8 + tm.tWTR_S, "CWL + 8 + tWTR_S after WR")
        end
      end
    end
    if (write) begin
      `SF_DIMM_GAP(t_rd_any, tm.CL + 8 + 2 - tm.CWL, "CL + 8 + 2 - CWL after RD")
    end
    for (int ri = 0; ri < cfg.ranks(); ri++) begin
      if (ri != r) begin
        `SF_DIMM_GAP(t_cas_rank[ri], 8 + tm.tRTRS, "8 + tRTRS after a column command to another rank")
      end
    end
    bus_check(now + (write ? tm.CWL : tm.CL), r, write);

    coordinates.rank = r[1:0];
    coordinates.bg   = g[2:0];
    coordinates.bank = b[1:0];
    coordinates.row  = bank_row[r][g][b][17:0];
    coordinates.col  = c.col;
    addr = coordinates;

    t_cas_rank[r] = now;
    if (track_accesses && write) wr_count[addr] = writes_at(addr) + 1;
    if (track_accesses && !write) begin
      rd_count[addr] = reads_at(addr) + 1;
      rd_order.push_back(addr);
    end
    if (write) begin
      t_wr[r][g][b] = now;
      t_wr_bg[r][g] = now;
      expect_write(cycle, open, addr);
    end else begin
      t_rd[r][g][b] = now;
      t_rd_bg[r][g] = now;
      t_rd_any      = now;
      expect_read(cycle, 0, addr);
    end

    // Auto-precharge starts once the write recovery or read-to-precharge time and tRAS are met
    if (c.ap && open) begin
      longint start;
      start = write ? now + tm.CWL + 8 + tm.tWR : now + tm.tRTP;
      if (t_act[r][g][b] + tm.tRAS > start) start = t_act[r][g][b] + tm.tRAS;
      set_bank(r, g, b, 0, 0);
      t_pre[r][g][b] = start;
    end
  endfunction

  // A burst of eight clocks at start; overlap is a collision, and a rank switch in one direction needs tRTRS
  protected function void bus_check(longint start, int r, bit write);
    longint other_start;
    longint gap;
    for (int i = 0; i < 4; i++) begin
      other_start = burst_start[i];
      if (other_start == NeverClk) continue;
      if (start < other_start + 8 && other_start < start + 8) begin
        violate($sformatf("data burst at clock %0d overlaps the burst at clock %0d", start, other_start));
      end else if (burst_rank[i] != r && burst_write[i] == write) begin
        gap = (start > other_start) ? start - (other_start + 8) : other_start - (start + 8);
        if (gap < tm.tRTRS) violate($sformatf("rank switch on the data bus with %0d idle clocks, tRTRS %0d",
                                               gap, tm.tRTRS));
      end
    end
    burst_start[burst_pos] = start;
    burst_rank[burst_pos]  = r;
    burst_write[burst_pos] = write;
    burst_pos              = (burst_pos + 1) % 4;
  endfunction

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  protected function void expect_write(longint cycle, bit keep, bit [31:0] addr);
    sf_dimm_write w;
    w           = new();
    w.due       = cycle + cfg.wrdata_lat;
    w.addr      = addr;
    w.keep      = keep;
    w.crc_error = crc_pending;
    crc_pending = 0;
    wr_queue.push_back(w);
    if (keep) pending_wr[addr] = w;
  endfunction

  protected function void expect_read(longint cycle, bit mrr, bit [31:0] addr);
    sf_dimm_read rd;
    rd        = new();
    rd.due    = cycle + cfg.rd_lat[chan];
    rd.mrr    = mrr;
    rd.addr   = addr;
    if (mrr) begin
      rd.data = '0;
      rd.data[7:0] = mode_reg[addr[9:8]][addr[7:0]];
    end else if (pending_wr.exists(addr)) begin
      rd.after = pending_wr[addr];
    end else begin
      rd.data = peek(addr);
    end
    rd_queue.push_back(rd);
  endfunction

  // Write data of this cycle; returns 1 when a write-CRC error must raise alert
  function bit wr_data(longint cycle, bit enable, bit [639:0] data);
    sf_dimm_write w;
    bit crc_hit;
    crc_hit     = 0;
    last_stored = 0;
    cur_clk     = cycle * 8;
    cur_is_row  = 0;
    cur_col     = '0;

    while (wr_queue.size() != 0 && wr_queue[0].due < cycle) begin
      w = wr_queue.pop_front();
      violate($sformatf("write data of the WR in cycle %0d never came", w.due - cfg.wrdata_lat));
      w.arrived = 1;
      w.data    = peek(w.addr);
      if (pending_wr.exists(w.addr) && pending_wr[w.addr] == w) pending_wr.delete(w.addr);
    end

    if (wr_queue.size() != 0 && wr_queue[0].due == cycle) begin
      w = wr_queue.pop_front();
      if (!enable) begin
        violate($sformatf("no write data %0d cycles after the WR", cfg.wrdata_lat));
      end else if (w.keep && w.crc_error) begin
        crc_hit = 1;
      end else if (w.keep) begin
        poke(w.addr, data);
        last_wr_addr = w.addr;
        any_write    = 1;
        last_stored  = 1;
      end
      w.arrived = 1;
      w.data    = peek(w.addr);
      if (pending_wr.exists(w.addr) && pending_wr[w.addr] == w) pending_wr.delete(w.addr);
    end else if (enable) begin
      violate($sformatf("write data without a WR %0d cycles earlier", cfg.wrdata_lat));
    end
    return crc_hit;
  endfunction

  function bit read_due(longint cycle);
    return rd_queue.size() != 0 && rd_queue[0].due <= cycle;
  endfunction

  // Burst of the read due now; returns 0 when the DIMM stays silent
  function bit pop_read(longint cycle, output bit [639:0] data);
    sf_dimm_read rd;
    rd = rd_queue.pop_front();
    while (rd_queue.size() != 0 && rd_queue[0].due <= cycle) begin
      cur_clk = cycle * 8;
      violate("two read bursts due in one cycle");
      rd = rd_queue.pop_front();
    end

    if (rd.after != null) begin
      if (!rd.after.arrived) begin
        cur_clk = cycle * 8;
        violate("read returned before the data of an earlier write to its burst arrived");
        data = peek(rd.addr);
      end else begin
        data = rd.after.data;
      end
    end else begin
      data = rd.data;
    end

    if (dead_kind == 4) return 0;
    if (rd.mrr) return 1;
    apply_faults(rd.addr, data);
    return 1;
  endfunction

  // Failed address path: a written line one coordinate bit away when there is one, else any
  // other written line. Column 0 against 1 and neighbouring bank groups and banks come first.
  protected function bit [31:0] misdirected(bit [31:0] addr);
    dram_addr_t near;
    bit [31:0]  other;
    near = dram_addr_t'(addr);
    case ($urandom % 4)
      0: near.col[0] ^= 1'b1;
      1: near.bg[0] ^= 1'b1;
      2: near.bank[0] ^= 1'b1;
      default: near = dram_addr_t'(addr ^ (32'd1 << ($urandom % DramAddrWidth)));
    endcase
    if (mem.exists(32'(near))) begin
      near_reads++;
      return 32'(near);
    end

    far_reads++;
    for (int tries = 0; tries < 8 && other_lines.size() != 0; tries++) begin
      other = other_lines[$urandom % other_lines.size()];
      if (other != addr && mem.exists(other)) return other;
    end
    return addr ^ 32'd1;
  endfunction

  protected function void apply_faults(bit [31:0] addr, inout bit [639:0] data);
    bit [3:0] nibble;
    case (dead_kind)
      1: begin
        for (int i = 0; i < 20; i++) data[32*i +: 32] = $urandom();
        return;
      end
      2: begin
        data = '0;
        return;
      end
      3: begin
        data = '1;
        return;
      end
      5: begin
        if (mem.exists(addr ^ 32'd1)) data = mem[addr ^ 32'd1];
        else if (any_write && last_wr_addr != addr) data = peek(last_wr_addr);
        else data = {20{32'h5a5a_c3c3}};
        return;
      end
      6: begin
        data = peek(misdirected(addr));
        return;
      end
      default: ;
    endcase

    for (int d = 0; d < 10; d++) begin
      if (dev_kind[d] == 0) continue;
      for (int beat = 0; beat < 16; beat++) begin
        nibble = data[40*beat + 4*d +: 4];
        case (dev_kind[d])
          1: nibble ^= beat[0] ? dev_pattern[d][7:4] : dev_pattern[d][3:0];
          2: nibble = 4'h0;
          3: nibble = 4'hf;
          4: nibble = 4'($urandom());
          5: nibble ^= 4'h1;
          default: ;
        endcase
        data[40*beat + 4*d +: 4] = nibble;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CA-parity block, driven by the PHY model
  // ---------------------------------------------------------------------------

  function void drop_row(longint cycle, phy_row_t c);
    dropped++;
  endfunction

  // A dropped WR still gets its data from the controller, which we swallow
  function void drop_col(longint cycle, phy_col_t c);
    dropped++;
    if (c.op == COL_WR) expect_write(cycle, 0, '0);
  endfunction

  function void close_all(longint cycle, longint now);
    for (int r = 0; r < Ranks; r++) begin
      for (int g = 0; g < Groups; g++) begin
        for (int b = 0; b < Banks; b++) begin
          if (bank_open[r][g][b]) begin
            set_bank(r, g, b, 0, 0);
            t_pre[r][g][b] = now;
          end
        end
      end
    end
    diverged       = 1;
    diverged_cycle = cycle;
  endfunction

  // Ranks that were activated but never refreshed over a long run
  function void final_check(longint cycle);
    bit activated;
    cur_clk    = cycle * 8;
    cur_is_row = 1;
    cur_row    = '0;
    for (int r = 0; r < cfg.ranks(); r++) begin
      activated = 0;
      for (int i = 0; i < 4; i++) if (faw_ring[r][i] != NeverClk) activated = 1;
      if (activated && !ref_on[r] && cur_clk > (longint'(cfg.postpone_max) + 2) * tm.tREFI) begin
        violate($sformatf("rank %0d activated but never refreshed", r));
      end
    end
  endfunction

  `undef SF_DIMM_GAP

endclass
