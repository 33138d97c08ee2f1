// Read-path account per group, from the observation points inside the block and the AR channels

typedef class sf_tb_env;

class sf_read_account;
  localparam int ActKinds = 9;

  sf_tb_env env;
  virtual sf_obs_if obs;

  bit     running;
  bit     enabled;
  longint cycles;
  longint pending_sum[2];
  int     pending_min[2];
  longint row_ready_sum[2];
  longint col_ready_sum[2];
  longint act[2][ActKinds];
  longint enq[2][5];
  longint held_sum[2];
  longint slot_wait_sum[2];
  longint id_wait_sum[2];
  longint r_wait_sum[2];
  int     bank_reads[2][4][8][4];

  function new(sf_tb_env env, virtual sf_obs_if obs);
    this.env = env;
    this.obs = obs;
    clear();
  endfunction

  static function string act_name(int kind);
    case (kind)
      0:       return "ACT";
      1:       return "other row command";
      2:       return "no closed bank wanted";
      3:       return "tFAW";
      4:       return "a bank ready";
      5:       return "tRRD";
      6:       return "bank busy (tRC)";
      7:       return "refresh";
      default: return "several limits";
    endcase
  endfunction

  function void clear();
    cycles = 0;
    foreach (pending_sum[g]) begin
      pending_sum[g]   = 0;
      pending_min[g]   = 1 << 20;
      row_ready_sum[g] = 0;
      col_ready_sum[g] = 0;
      held_sum[g]      = 0;
      slot_wait_sum[g] = 0;
      id_wait_sum[g]   = 0;
      r_wait_sum[g]    = 0;
    end
    foreach (act[g, k]) act[g][k] = 0;
    foreach (enq[g, k]) enq[g][k] = 0;
    foreach (bank_reads[g, r, b, k]) bank_reads[g][r][b][k] = 0;
  endfunction

  local function void sample();
    cycles++;
    for (int g = 0; g < 2; g++) begin
      bit kinds[ActKinds];
      pending_sum[g] += obs.rd_pending[g];
      if (obs.rd_pending[g] < pending_min[g]) pending_min[g] = obs.rd_pending[g];
      row_ready_sum[g] += obs.rd_row_ready[g];
      col_ready_sum[g] += obs.rd_col_ready[g];
      kinds = '{obs.act_sent[g], obs.act_row_other[g], obs.act_no_request[g], obs.act_faw[g], obs.act_ready[g],
                obs.act_rrd[g], obs.act_bank[g], obs.act_refresh[g], obs.act_mixed[g]};
      foreach (kinds[k]) act[g][k] += longint'(kinds[k]);
      enq[g][0] += longint'(obs.enq_sent[g]);
      enq[g][1] += longint'(obs.enq_stall[g]);
      enq[g][2] += longint'(obs.enq_no_slot[g]);
      enq[g][3] += longint'(obs.enq_quota[g]);
      enq[g][4] += longint'(obs.enq_no_offer[g]);
      held_sum[g] += longint'(RrbDepth - obs.slots_free[g]);
      for (int p = 0; p < 4; p++) begin
        slot_wait_sum[g] += obs.slot_wait[p][g];
        id_wait_sum[g]   += obs.id_wait[p][g];
        r_wait_sum[g]    += obs.r_wait[p][g];
      end
    end
  endfunction

  // Reads accepted on the AR channels, by group and bank after the map
  local function void sample_ar();
    for (int p = 0; p < 4; p++) begin
      bit         group;
      dram_addr_t addr;
      if (!(env.axi_vif[p].arvalid && env.axi_vif[p].arready)) continue;
      env.map.decode(40'(env.axi_vif[p].araddr >> 8), group, addr);
      bank_reads[group][addr.rank][addr.bg][addr.bank]++;
    end
  endfunction

  task run();
    if (running) return;
    running = 1;
    fork
      forever begin
        @(posedge env.sys.clk);
        if (enabled && env.sys.rst_n) begin
          sample_ar();
          sample();
        end
      end
    join_none
  endtask

  function real mean(longint sum);
    return (cycles > 0) ? real'(sum) / real'(cycles) : 0.0;
  endfunction

  function real share(longint count);
    return (cycles > 0) ? 100.0 * real'(count) / real'(cycles) : 0.0;
  endfunction

  // Spread of the accepted reads over the banks in use: the busiest and the quietest bank
  // against the mean
  function void spread(int g, int ranks, int bgs, int banks, output real low, output real high);
    int  total;
    int  most;
    int  least;
    real avg;
    total = 0;
    most  = 0;
    least = 1 << 30;
    for (int r = 0; r < ranks; r++)
      for (int b = 0; b < bgs; b++)
        for (int k = 0; k < banks; k++) begin
          total += bank_reads[g][r][b][k];
          if (bank_reads[g][r][b][k] > most) most = bank_reads[g][r][b][k];
          if (bank_reads[g][r][b][k] < least) least = bank_reads[g][r][b][k];
        end
    avg  = real'(total) / real'(ranks * bgs * banks);
    low  = (avg > 0.0) ? real'(least) / avg : 0.0;
    high = (avg > 0.0) ? real'(most) / avg : 0.0;
  endfunction

  function void report(string what, int ranks, int bgs, int banks);
    for (int g = 0; g < 2; g++) begin
      string line;
      real   low;
      real   high;
      real   held;
      real   id_wait;
      real   r_wait;
      line = "";
      for (int k = 0; k < ActKinds; k++)
        line = {line, $sformatf("%s%s %0.1f%%", (k == 0) ? "" : ", ", act_name(k), share(act[g][k]))};
      $display("%s, group %0d row slots over %0d cycles: %s", what, g, cycles, line);
      $display("%s, group %0d read queue: %0.1f pending on average, %0d at least; %0.2f row and %0.2f column candidates with their timing met per cycle",
               what, g, mean(pending_sum[g]), pending_min[g], mean(row_ready_sum[g]), mean(col_ready_sum[g]));
      held    = mean(held_sum[g]);
      id_wait = mean(id_wait_sum[g]);
      r_wait  = mean(r_wait_sum[g]);
      $display("%s, group %0d return slots: %0.1f of %0d held, %0.1f of them by lines back and waiting for an older read with their ID, %0.1f by lines waiting for the R channel; %0.1f reads waiting in the port tables for a slot",
               what, g, held, RrbDepth, id_wait, r_wait, mean(slot_wait_sum[g]));
      $display("%s, group %0d read enqueue: sent %0.1f%%, scheduler full %0.1f%%, no free slot %0.1f%%, quota %0.1f%%, no offer %0.1f%%",
               what, g, share(enq[g][0]), share(enq[g][1]), share(enq[g][2]), share(enq[g][3]), share(enq[g][4]));
      spread(g, ranks, bgs, banks, low, high);
      $display("%s, group %0d bank spread of the accepted reads: quietest bank %0.2f and busiest %0.2f of the mean over %0d banks",
               what, g, low, high, ranks * bgs * banks);
    end
  endfunction
endclass
