// Urgent same-bank refresh beside urgent hot-row RFMs

// Closed pages on three rows of bank index 0 and one row of each other index, all in bank group
// 0 of both groups, so hot-row RFMsb keep turning urgent while POSTPONE_MAX 1 makes every
// refresh set urgent at its due point. Once a rank is urgent, no new ACT may reach the bank
// index of its next REFsb before that REFsb.
class test_urgent_bank_block extends sf_param_test_base;
  localparam int Refi      = 544;
  localparam int Threshold = 21;
  localparam int Columns   = 8;
  localparam int Intervals = 24;

  // An ACT on the PHY up to three cycles after the block begins was picked before it, because
  // a request takes three cycles to its ACT on the PHY (a closed-bank read reaches the PHY
  // 3 + TIMING_RCD cycles after its request). The testbench takes the enable time from the
  // return of the APB write, which is no earlier than the write itself, so its due points are
  // never early.
  localparam int Allowance = 3;

  sf_refresh_watch refresh;

  // Latest REFsb per group and rank, and the urgent set the RFMs are matched against
  longint last_refsb[2][4];
  longint urgent_due[2][4];
  bit     met_rfm[2][4];

  // Outcome
  int     sets_urgent[2];
  int     sets_with_rfm[2];
  int     blocked_acts;
  int     other_acts;
  int     late_min = 1 << 30;
  int     late_max;
  int     refsb_delay_max;
  int     rfms[2];

  function new();
    super.new("test_urgent_bank_block");
    watchdog = 1000000;
  endfunction

  function void configure();
    env.dcfg.same_bank     = 1;
    env.dcfg.postpone_max  = 1;
    env.dcfg.raa_imt       = 500;
    env.dcfg.raa_mmt       = 1000;
    env.dcfg.hot_threshold = Threshold;
    env.fw.hot_threshold   = Threshold;
    env.fw.page_policy     = 1;
    env.tm.tREFI           = 8 * Refi;
  endfunction

  function bit [39:0] line_at(int group, int bank, int row, int col);
    dram_addr_t addr;
    addr      = '0;
    addr.bank = BankWidth'(bank);
    addr.row  = RowWidth'(row);
    addr.col  = ColWidth'(col);
    return env.map.encode(1'(group), addr);
  endfunction

  // Three rows of bank index 0 and one of every other index, bank group 0 of both groups
  function void make_rows();
    int rows[$];
    int row;
    pool.delete();
    while (rows.size() < 3 + env.dcfg.banks() - 1) begin
      row = 1 + int'($urandom % ((1 << env.dcfg.row_bits) - 1));
      if (!(row inside {rows})) rows.push_back(row);
    end
    for (int g = 0; g < 2; g++) begin
      foreach (rows[i]) begin
        for (int c = 0; c < Columns; c++) pool.push_back(line_at(g, (i < 3) ? 0 : i - 2, rows[i], c));
      end
    end
    sf_tb_report::info($sformatf("bank index 0 rows %0d, %0d and %0d, other indexes rows %p", rows[0], rows[1],
                                 rows[2], rows[3:$]));
  endfunction

  // Lowest bank index whose REFsb the current set still lacks
  function int next_index(int group, int rank);
    int fewest;
    fewest = refresh.sent[group][rank][0];
    for (int b = 1; b < env.dcfg.banks(); b++)
      if (refresh.sent[group][rank][b] < fewest) fewest = refresh.sent[group][rank][b];
    for (int b = 0; b < env.dcfg.banks(); b++) if (refresh.sent[group][rank][b] == fewest) return b;
    return 0;
  endfunction

  // Due point of the interval that made the rank urgent, or -1 while it is not urgent
  function longint due_point(int group, int rank, longint now);
    int fewest;
    if (refresh.owed_now(group, rank, now) < env.dcfg.postpone_max) return -1;
    fewest = refresh.sent[group][rank][0];
    for (int b = 1; b < env.dcfg.banks(); b++)
      if (refresh.sent[group][rank][b] < fewest) fewest = refresh.sent[group][rank][b];
    return refresh.enable_time + longint'(fewest + env.dcfg.postpone_max) * longint'(Refi);
  endfunction

  local function void sample(int group, phy_row_t row, longint now);
    int     rank;
    int     next;
    longint due;
    longint since;
    rank = int'(row.rank);
    due  = due_point(group, rank, now);

    // A new urgent set starts the RFM match
    if (due >= 0 && due != urgent_due[group][rank]) begin
      urgent_due[group][rank] = due;
      met_rfm[group][rank]    = 0;
      sets_urgent[group]++;
    end

    case (row.op)
      ROW_ACT: begin
        if (due < 0) return;
        next  = next_index(group, rank);
        since = (last_refsb[group][rank] > due) ? last_refsb[group][rank] : due;
        if (int'(row.bank) != next) begin
          other_acts++;
          return;
        end
        if (now <= since + Allowance) return;
        blocked_acts++;
        if (int'(now - due) < late_min) late_min = int'(now - due);
        if (int'(now - due) > late_max) late_max = int'(now - due);
        if (blocked_acts <= 8)
          sf_tb_report::error($sformatf("group %0d rank %0d urgent since the due point at cycle %0d: ACT bg %0d bank %0d row %0d at cycle %0d, %0d cycles after the due point and before the REFsb of bank index %0d",
                                        group, rank, due, row.bg, row.bank, row.row, now, now - due, next));
      end
      ROW_REFSB: begin
        if (due >= 0 && int'(row.bank) == 0 && int'(now - due) > refsb_delay_max) refsb_delay_max = int'(now - due);
        refresh.sample(group, row, now);
        last_refsb[group][rank] = now;
      end
      ROW_RFMSB, ROW_RFMAB: begin
        rfms[group]++;
        if (due >= 0 && !met_rfm[group][rank]) begin
          met_rfm[group][rank] = 1;
          sets_with_rfm[group]++;
        end
      end
      default: refresh.sample(group, row, now);
    endcase
  endfunction

  task body();
    int chan;
    int max_raa;
    int max_row;
    int dimm_rfms;
    int raa_bad;
    int hot_bad;

    env.fw.boot();
    refresh = new(env.dcfg.postpone_max, Refi, env.dcfg.banks());
    refresh.enable_time = env.now();
    foreach (last_refsb[g, r]) last_refsb[g][r] = -1;
    foreach (urgent_due[g, r]) urgent_due[g][r] = -1;
    chan = reference_channel();
    fork
      forever begin
        @(posedge env.sys.clk);
        #1;
        if (env.sys.rst_n)
          for (int g = 0; g < 2; g++) sample(g, env.phy_vif[chan].row[g], env.now());
      end
    join_none

    make_rows();
    set_backpressure(100, 0);
    prefill();

    // Reads and writes half and half, a few queued per port
    write_pct  = 50;
    feed_depth = 24;
    feed_pool(16);
    env.wait_cycles(Intervals * Refi);
    stop_feeders();
    env.drain();

    hammer_figures(max_raa, max_row, dimm_rfms, raa_bad, hot_bad);
    $display("urgent refresh beside hot-row RFMs, REFI %0d, POSTPONE_MAX 1, HOT_ROW.THRESHOLD %0d, closed pages: %s",
             Refi, Threshold, refresh.summary());
    for (int g = 0; g < 2; g++)
      $display("group %0d: %0d urgent refresh sets, %0d of them with an RFM issued while urgent, %0d RFMs",
               g, sets_urgent[g], sets_with_rfm[g], rfms[g]);
    $display("ACTs to the bank index of the next REFsb of an urgent rank: %0d after the %0d-cycle allowance (%0d to %0d cycles after the due point); ACTs to other bank indexes of an urgent rank: %0d; first REFsb at most %0d cycles after its due point",
             blocked_acts, Allowance, (blocked_acts > 0) ? late_min : 0, late_max, other_acts, refsb_delay_max);
    $display("DIMM figures: largest RAA %0d, largest row count in a window %0d, %0d RFMs, %0d RAA and %0d hot-row violations",
             max_raa, max_row, dimm_rfms, raa_bad, hot_bad);

    if (blocked_acts > 0)
      sf_tb_report::error($sformatf("%0d ACTs reached the bank index of an urgent rank's next REFsb", blocked_acts));
    for (int g = 0; g < 2; g++)
      if (sets_with_rfm[g] == 0)
        sf_tb_report::error($sformatf("group %0d never issued an RFM while its rank was urgent, so the case was not reached", g));
  endtask
endclass

function automatic sf_test_base sf_test_create_urgent(string name);
  test_urgent_bank_block bank_block;
  case (name)
    "test_urgent_bank_block": begin bank_block = new(); return bank_block; end
    default: return null;
  endcase
endfunction
