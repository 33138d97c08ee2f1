// Unit testbench of sf_sched with sf_refresh: random traffic against a DDR5 timing checker

module tb_sched
  import sf_pkg::*;
#(
    // Scheduler depths and ranks held, reduced with -G for the layout's sizes
    parameter int ReadDepth       = ReadQueueDepth,
    parameter int WriteDepth      = WriteQueueDepth,
    parameter int MaintReadDepth  = MaintRdDepth,
    parameter int MaintWriteDepth = MaintWrDepth,
    parameter int StepDepth       = MaintDepth,
    parameter int Ranks           = MaxRanks
);

  // ---------------------------------------------------------------------------
  // Clock, reset, configuration
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  pop_cfg_t     pop;
  timing_cfg_t  tim;
  sched_cfg_t   scfg;
  refresh_cfg_t rcfg;
  logic         enable;
  int           alert_window;
  int           ca_window;

  string mode;
  int    run_cycles;
  int    num_ranks;
  int    num_bgs;
  int    num_banks;
  int    retry_rate;
  int    mnt_rate;
  int    rd_rate;
  int    wr_rate;
  int    hot_lines;
  bit    park;
  bit    debug;
  bit    debug_writes;
  bit    retry_write;
  // +collide: host reads, and some host writes, to the line of the oldest write-back waiting in the
  // step table, so that a read meets the write-back in the enqueue stage in the cycle a batch
  // drains it and must wait for it, and a write lands while it waits or in that cycle
  bit    collide;
  // +collide_drain: the read of the oldest waiting write-back's line is sent in every cycle in
  // which the group is in write mode or enters it and in no other, so that it meets most drains
  // without a backlog of older reads of that line in its bank
  bit    collide_drain;
  bit    collide_due;
  longint collide_line;
  int    collisions;
  int    collide_writes;
  int    late_enable;
  // +want_trigger: the run fails unless some write batch was started by the write-back trigger
  bit    want_trigger;
  int    trigger_batches;
  // +mode=aged: a full write stream beside over-age reads, with short write batches
  bit    aged;
  int    aged_phase_reads;
  int    aged_phases;
  int    aged_short_phases;
  // +mode=onebg: closed-page reads to one bank group, with frequent urgent refresh
  bit    onebg;
  int    act_pairs_at_rrd_l;
  int    rd_pairs_at_ccd_l;
  int    closes_near_rd;
  // +mode=wrap: one write-back waits in the step table through a self-refresh of rank 0 that is
  // longer than the period of its 16-bit age stamp, while host reads to that rank keep the group
  // in read mode
  bit     wrap;
  int     wrap_hold;
  int     wrap_phase;  // 0 before the step's RD, 1 held, 2 released, 3 turn allowed, 4 write mode
  int     wrap_phase_reads;
  longint wrap_arrival;
  longint wrap_release;
  longint wrap_allowed;
  longint wrap_turn;
  longint wrap_line;
  // +mode=fresh: one read per cycle to the open row of a bank that holds no other read, so nearly
  // every read is a fresh row hit, under urgent refresh at the postponement limit
  bit     fresh;
  int     fresh_hits;
  // +mode=behind: a read to the open row one cycle behind a host or maintenance read that misses
  // in the same bank
  bit         behind;
  int         behind_pairs;
  int         behind_bank;
  longint     behind_due;
  bit         behind_second_due;
  dram_addr_t behind_second;
  bit         behind_mnt_due;
  dram_addr_t behind_mnt;
  // +mode=switch: row hits streaming in rank 0 beside walk steps and a few host reads in rank 1
  bit     switch_ranks;
  longint switch_walk_wait;
  longint switch_host_wait;
  int     switch_walk_cols;
  int     switch_cols;
  int     switch_holds;
  // +mode=turn: reads and writes to two rows of each bank of one bank group, with short batches
  // and urgent refresh, so picks to one bank meet a mode turn or a refresh close
  bit     turn;
  int     turn_pairs;
  // +mode=urgent: closed-page reads and writes to three rows in each of four bank indices of bank
  // group 0, with same-bank refresh at the postponement limit and hot-row RFMs, so that an urgent
  // REF and an urgent RFM of other bank indices meet in one rank
  bit     urgent;
  int     urgent_beside;
  bit [MaxRanks-1:0][MaxBanks-1:0] urgent_prev1;
  bit [MaxRanks-1:0][MaxBanks-1:0] urgent_prev2;
  // +quiesce_every=N: a quiesce every N cycles in any mode, held for 50 cycles after its acknowledge
  int     quiesce_every;
  // Longest wait of a walk read in the switch mode, and of a host read past the age cap
  localparam int SwitchWaitMax = 256;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                   rd_req_valid;
  host_rd_req_t           rd_req;
  logic                   rd_req_ready;
  logic                   wr_req_valid;
  host_wr_req_t           wr_req;
  logic                   wr_req_ready;
  logic                   wdb_free_valid;
  logic [WdbIdxWidth-1:0] wdb_free_slot;
  logic                   mnt_req_valid;
  mnt_req_t               mnt_req;
  logic                   mnt_req_ready;
  logic                   mnt_done_valid;
  mnt_done_t              mnt_done;
  logic                   mdb_wr_valid;
  logic [MdbIdxWidth-1:0] mdb_wr_slot;
  logic [LineWidth-1:0]   mdb_wr_data;
  logic                   mdb_wr_ue;
  logic                   mdb_rd_en;
  logic [MdbIdxWidth-1:0] mdb_rd_slot;
  logic [LineWidth-1:0]   mdb_rd_data;
  refresh_req_t [MaxRanks-1:0] refresh_req;
  logic [MaxRanks-1:0]    rank_sr;
  sched_col_t             col_cmd;
  phy_row_t               row_cmd;
  logic                   rd_retire_valid;
  entry_id_t              rd_retire;
  logic                   wr_retire_valid;
  entry_id_t              wr_retire;
  logic [MaxRanks-1:0]    close_ok;
  logic                   col_requeue_valid;
  entry_id_t              col_requeue;
  logic                   pick_stop;
  logic                   banks_closed;
  logic                   quiesce_req;
  logic                   quiesce_ack;
  logic                   idle;
  phy_row_t               row_retire;
  phy_row_t               row_requeue;

  sf_refresh u_refresh (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .enable_i            (enable),
    .pop_cfg_i           (pop),
    .timing_cfg_i        (tim),
    .refresh_cfg_i       (rcfg),
    .row_issue_i         (row_cmd),
    .join_issue_i        (1'b0),
    .row_retire_i        (row_retire),
    .row_requeue_i       (row_requeue),
    .rank_self_refresh_i (rank_sr),
    .refresh_req_o       (refresh_req)
  );

  // Power gate stand-in: stop the picks, send the wanted power-state command a cycle later like a
  // pick, and hold off until the rank controller has seen it
  phy_row_t   power_want;
  logic [2:0] power_hold_q;
  logic       power_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_hold_q <= '0;
    end else if (power_hold_q != '0) begin
      power_hold_q <= power_hold_q - 1'b1;
    end else if (power_want.op != ROW_NOP && !pick_stop) begin
      power_hold_q <= 3'd6;
    end
  end

  assign power_send = power_hold_q == 3'd5 && !pick_stop;

  sf_sched #(
    .ReadDepth      (ReadDepth),
    .WriteDepth     (WriteDepth),
    .MaintReadDepth (MaintReadDepth),
    .MaintWriteDepth(MaintWriteDepth),
    .StepDepth      (StepDepth),
    .Ranks          (Ranks)
  ) u_sched (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .pop_cfg_i           (pop),
    .timing_cfg_i        (tim),
    .sched_cfg_i         (scfg),
    .enable_i            (enable),
    .rd_req_valid_i      (rd_req_valid),
    .rd_req_i            (rd_req),
    .rd_req_ready_o      (rd_req_ready),
    .wr_req_valid_i      (wr_req_valid),
    .wr_req_i            (wr_req),
    .wr_req_ready_o      (wr_req_ready),
    .wdb_free_valid_o    (wdb_free_valid),
    .wdb_free_slot_o     (wdb_free_slot),
    .mnt_req_valid_i     (mnt_req_valid),
    .mnt_req_i           (mnt_req),
    .mnt_req_ready_o     (mnt_req_ready),
    .mnt_done_valid_o    (mnt_done_valid),
    .mnt_done_o          (mnt_done),
    .mdb_wr_valid_i      (mdb_wr_valid),
    .mdb_wr_slot_i       (mdb_wr_slot),
    .mdb_wr_data_i       (mdb_wr_data),
    .mdb_wr_ue_i         (mdb_wr_ue),
    .mdb_rd_en_i         (mdb_rd_en),
    .mdb_rd_slot_i       (mdb_rd_slot),
    .mdb_rd_data_o       (mdb_rd_data),
    .refresh_req_i       (refresh_req),
    .rank_self_refresh_o (rank_sr),
    .col_cmd_o           (col_cmd),
    .row_cmd_o           (row_cmd),
    .rd_retire_valid_i   (rd_retire_valid),
    .rd_retire_i         (rd_retire),
    .wr_retire_valid_i   (wr_retire_valid),
    .wr_retire_i         (wr_retire),
    .col_requeue_valid_i (col_requeue_valid),
    .col_requeue_i       (col_requeue),
    .pick_stop_i         (pick_stop || power_hold_q != '0 || power_want.op != ROW_NOP),
    .banks_closed_i      (banks_closed),
    .close_ok_o          (close_ok),
    .power_want_o        (power_want),
    .power_send_i        (power_send),
    .power_cmd_i         (power_want),
    .quiesce_req_i       (quiesce_req),
    .quiesce_ack_o       (quiesce_ack),
    .join_i              (1'b0),
    .join_refresh_i      (1'b0),
    .join_refresh_done_o (),
    .join_refresh_issue_o(),
    .idle_o              (idle)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  longint cyc;
  int     errors;
  int     violations;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
    end
  endtask

  task automatic violation(input string msg);
    violations++;
    if (violations <= 20) begin
      $display("TIMING cycle %0d: %s", cyc, msg);
    end
  endtask

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Write records in enqueue order per line; state 0 queued, 1 issued, 2 retired
  int     wr_state[int];
  int     last_write[longint];
  longint last_host_wr_acc[longint];
  longint prev_host_wr_acc[longint];
  int     next_uid;

  // Host reads by return slot
  typedef struct {
    bit     busy;
    int     state;
    longint addr;
    longint acc;
    int     blocker;
    longint data_at;
  } host_rd_t;
  host_rd_t rds[RrbDepth];

  // Host writes by buffer slot
  typedef struct {
    bit     busy;
    int     state;
    longint addr;
    longint acc;
    int     uid;
    int     blocker;
    bit     freed_pending;
  } host_wr_t;
  host_wr_t wrs[WdbDepth];

  // Maintenance steps by line
  typedef struct {
    int     state;      // 0 read queued, 1 read issued, 2 read retired, 3 data written, 4 write issued, 5 done
    longint acc;
    int     slot;
    int     blocker;
    bit     dirty;
    bit     ue;
    bit     skip;
    mnt_kind_e kind;
    int     uid;
    logic [LineWidth-1:0] data;
    mnt_result_e expect_result;
  } step_t;
  step_t  steps[longint];
  longint step_of_slot[int];
  int     slot_of_mnt_rd[int];
  int     slot_of_mnt_wr[int];
  longint waiting[$];
  int     drain_collisions;
  longint enq_read_line_q;

  // Write-backs that a read met in the enqueue stage, and how many of them a batch left unissued
  bit     met_writeback[int];
  int     met_left_behind;
  bit     write_mode_seen_q;
  longint rd_line_now;
  int     enq_read_slot_q;
  int     rd_slot_now;

  int     reads_done;
  int     writes_done;
  int     steps_done;
  int     reads_sent;
  int     writes_sent;
  int     steps_sent;
  longint worst_wait;
  string  worst_what;
  longint col_count;
  longint act_count;
  longint window_start;

  function automatic longint key(input dram_addr_t addr);
    return longint'(addr);
  endfunction

  // Read-side account over the measured window, from the scheduler's observation points
  localparam int ActKinds = 9;
  bit     account_on;
  longint acct_cycles;
  longint acct_pending_sum;
  int     acct_pending_min;
  longint acct_row_ready_sum;
  longint acct_col_ready_sum;
  longint acct_act[ActKinds];
  int     acct_bank_reads[MaxRanks][MaxBankGroups][MaxBanks];

  task automatic account_clear();
    acct_cycles        = 0;
    acct_pending_sum   = 0;
    acct_pending_min   = 1 << 20;
    acct_row_ready_sum = 0;
    acct_col_ready_sum = 0;
    foreach (acct_act[k]) acct_act[k] = 0;
    foreach (acct_bank_reads[r, g, k]) acct_bank_reads[r][g][k] = 0;
  endtask

  always @(posedge clk) begin
    if (account_on && rst_n) begin
      bit kinds[ActKinds];
      acct_cycles++;
      acct_pending_sum += u_sched.obs_rd_pending;
      if (u_sched.obs_rd_pending < acct_pending_min) acct_pending_min = u_sched.obs_rd_pending;
      acct_row_ready_sum += u_sched.obs_rd_row_ready;
      acct_col_ready_sum += u_sched.obs_rd_col_ready;
      kinds = '{u_sched.obs_act_sent, u_sched.obs_act_row_other, u_sched.obs_act_no_request, u_sched.obs_act_faw,
                u_sched.obs_act_ready, u_sched.obs_act_rrd, u_sched.obs_act_bank, u_sched.obs_act_refresh,
                u_sched.obs_act_mixed};
      foreach (kinds[k]) acct_act[k] += longint'(kinds[k]);
      if (rd_req_valid && rd_req_ready) acct_bank_reads[rd_req.addr.rank][rd_req.addr.bg][rd_req.addr.bank]++;
    end
  end

  task automatic account_report();
    string names[ActKinds] = '{"ACT", "other row command", "no closed bank wanted", "tFAW", "a bank ready", "tRRD",
                               "bank busy (tRC)", "refresh", "several limits"};
    string line;
    int    most;
    int    least;
    int    total;
    real   avg;
    line = "";
    foreach (acct_act[k])
      line = {line, $sformatf("%s%s %0.1f%%", (k == 0) ? "" : ", ", names[k],
                              100.0 * real'(acct_act[k]) / real'(acct_cycles))};
    $display("RESULT row slots over %0d cycles: %s", acct_cycles, line);
    $display("RESULT read queue: %0.1f pending on average, %0d at least; %0.2f row and %0.2f column candidates with their timing met per cycle",
             real'(acct_pending_sum) / real'(acct_cycles), acct_pending_min,
             real'(acct_row_ready_sum) / real'(acct_cycles), real'(acct_col_ready_sum) / real'(acct_cycles));
    most  = 0;
    least = 1 << 30;
    total = 0;
    for (int r = 0; r < num_ranks; r++)
      for (int g = 0; g < num_bgs; g++)
        for (int k = 0; k < num_banks; k++) begin
          total += acct_bank_reads[r][g][k];
          if (acct_bank_reads[r][g][k] > most) most = acct_bank_reads[r][g][k];
          if (acct_bank_reads[r][g][k] < least) least = acct_bank_reads[r][g][k];
        end
    avg = real'(total) / real'(num_ranks * num_bgs * num_banks);
    $display("RESULT bank spread of the accepted reads: quietest bank %0.2f and busiest %0.2f of the mean over %0d banks",
             real'(least) / avg, real'(most) / avg, num_ranks * num_bgs * num_banks);
  endtask

  // ---------------------------------------------------------------------------
  // DDR5 timing checker, from the timing table of the specification
  // ---------------------------------------------------------------------------

  localparam longint Never = -1000000;
  localparam int NumWrEntriesTb = WriteQueueDepth + MaintDepth;

  bit     open_b[MaxRanks][MaxBankGroups][MaxBanks];
  int     row_b[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_act[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_pre[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_rd[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_wr[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_refsb_b[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_rfmsb_b[MaxRanks][MaxBankGroups][MaxBanks];
  longint t_cas[MaxRanks][MaxBankGroups][2];
  longint t_act_bg[MaxRanks][MaxBankGroups];
  longint t_act_rank[MaxRanks];
  longint faw_hist[MaxRanks][4];
  longint t_pre_rank[MaxRanks];
  longint t_refab[MaxRanks];
  longint t_rfmab[MaxRanks];
  longint t_refsb[MaxRanks];
  longint t_pde[MaxRanks];
  longint t_pdx[MaxRanks];
  longint t_srx[MaxRanks];
  bit     in_pd[MaxRanks];
  bit     in_sr[MaxRanks];
  longint ref_count[MaxRanks];
  longint ref_base[MaxRanks];
  longint bank_refs[MaxRanks][MaxBanks];
  int     raa[MaxRanks][MaxBankGroups][MaxBanks];
  int     row_acts[longint];
  int     raa_peak;
  int     row_peak;

  task automatic checker_reset();
    for (int r = 0; r < MaxRanks; r++) begin
      for (int g = 0; g < MaxBankGroups; g++) begin
        for (int k = 0; k < MaxBanks; k++) begin
          open_b[r][g][k]    = 1'b0;
          t_act[r][g][k]     = Never;
          t_pre[r][g][k]     = Never;
          t_rd[r][g][k]      = Never;
          t_wr[r][g][k]      = Never;
          t_refsb_b[r][g][k] = Never;
          t_rfmsb_b[r][g][k] = Never;
        end
        t_cas[r][g][0] = Never;
        t_cas[r][g][1] = Never;
        t_act_bg[r][g] = Never;
      end
      t_act_rank[r] = Never;
      for (int i = 0; i < 4; i++) faw_hist[r][i] = Never;
      t_pre_rank[r] = Never;
      t_refab[r]    = Never;
      t_rfmab[r]    = Never;
      t_refsb[r]    = Never;
      t_pde[r]      = Never;
      t_pdx[r]      = Never;
      t_srx[r]      = Never;
      in_pd[r]      = 1'b0;
      in_sr[r]      = 1'b0;
      ref_count[r]  = 0;
      ref_base[r]   = 0;
      for (int k = 0; k < MaxBanks; k++) bank_refs[r][k] = 0;
      for (int g = 0; g < MaxBankGroups; g++) begin
        for (int k = 0; k < MaxBanks; k++) raa[r][g][k] = 0;
      end
    end
    raa_peak = 0;
    row_peak = 0;
  endtask

  task automatic need(input longint since, input int spacing, input string what);
    if (cyc - since < spacing) begin
      violation($sformatf("%s: %0d cycles, need %0d", what, cyc - since, spacing));
    end
  endtask

  // Constraints of any command to a rank
  task automatic rank_any(input int r, input string what);
    need(t_refab[r], tim.rfc1, {what, " after REFab (RFC1)"});
    need(t_rfmab[r], tim.rfm, {what, " after RFMab (RFM)"});
    need(t_pdx[r], tim.xp, {what, " after PDX (XP)"});
    need(t_srx[r], tim.xs, {what, " after SRX (XS)"});
    if (in_pd[r] || in_sr[r]) begin
      violation($sformatf("%s to rank %0d in power-down or self-refresh", what, r));
    end
  endtask

  // Precharge of one bank, explicit or implied
  task automatic close_bank(input int r, input int g, input int k, input string what);
    if (open_b[r][g][k]) begin
      need(t_act[r][g][k], tim.ras, {what, " (RAS)"});
      need(t_rd[r][g][k], tim.rtp, {what, " (RTP)"});
      need(t_wr[r][g][k], tim.wr, {what, " (WR)"});
      t_pre[r][g][k]  = cyc;
      open_b[r][g][k] = 1'b0;
    end
  endtask

  task automatic bank_ready(input int r, input int g, input int k, input string what);
    if (open_b[r][g][k]) begin
      violation($sformatf("%s with bank %0d/%0d/%0d open", what, r, g, k));
    end
    need(t_pre[r][g][k], tim.rp, {what, " after PRE (RP)"});
  endtask

  task automatic check_row(input phy_row_t cmd);
    int r;
    r = cmd.rank;
    if (r >= num_ranks) begin
      violation($sformatf("row command to absent rank %0d", r));
      return;
    end
    if (!enable) begin
      violation($sformatf("%s before enable", cmd.op.name()));
    end
    case (cmd.op)
      ROW_ACT: begin
        int g;
        int k;
        g = cmd.bg;
        k = cmd.bank;
        rank_any(r, "ACT");
        bank_ready(r, g, k, "ACT");
        need(t_act[r][g][k], tim.rc, "ACT to ACT same bank (RC)");
        need(t_refsb_b[r][g][k], tim.rfcsb, "ACT after REFsb (RFCSB)");
        need(t_rfmsb_b[r][g][k], tim.rfmsb, "ACT after RFMsb (RFMSB)");
        need(t_act_bg[r][g], tim.rrd_l, "ACT same bank group (RRD_L)");
        if (cyc - t_act_bg[r][g] == longint'(tim.rrd_l)) act_pairs_at_rrd_l++;
        need(t_act_rank[r], tim.rrd_s, "ACT same rank (RRD_S)");
        need(t_refsb[r], tim.refsbrd, "ACT after REFsb (REFSBRD)");
        need(faw_hist[r][3], tim.faw, "fifth ACT (FAW)");
        if (g >= num_bgs || k >= num_banks) violation("ACT to absent bank");
        for (int i = 3; i > 0; i--) faw_hist[r][i] = faw_hist[r][i-1];
        faw_hist[r][0]  = cyc;
        t_act[r][g][k]  = cyc;
        t_act_bg[r][g]  = cyc;
        t_act_rank[r]   = cyc;
        open_b[r][g][k] = 1'b1;
        row_b[r][g][k]  = cmd.row;
        act_count++;

        // Rolling activation count and per-row count since the bank's last RFM
        raa[r][g][k]++;
        if (raa[r][g][k] > raa_peak) raa_peak = raa[r][g][k];
        if (rcfg.raa_mmt != 0 && raa[r][g][k] > rcfg.raa_mmt) begin
          violation($sformatf("bank %0d/%0d/%0d has %0d activations, RAA maximum %0d", r, g, k, raa[r][g][k],
                              rcfg.raa_mmt));
        end
        begin
          longint row_key;
          row_key = (longint'(r * MaxBankGroups * MaxBanks + g * MaxBanks + k) << 20) | longint'(cmd.row);
          if (!row_acts.exists(row_key)) row_acts[row_key] = 0;
          row_acts[row_key]++;
          if (row_acts[row_key] > row_peak) row_peak = row_acts[row_key];
          if (rcfg.hot_threshold != 0 && row_acts[row_key] > int'(rcfg.hot_threshold)) begin
            violation($sformatf("row %0d of bank %0d/%0d/%0d activated %0d times, threshold %0d", cmd.row, r, g,
                                k, row_acts[row_key], rcfg.hot_threshold));
            if (debug) begin
              $display("HOT cyc %0d hot %0d fresh %0d block %0d rfm %0d/%0d bank %0d line %h",
                       cyc, u_refresh.hot[r * 32 + g * 4 + k], u_refresh.u_hot.fresh_q[r * 32 + g * 4 + k],
                       refresh_req[r].act_block[g][k], refresh_req[r].rfm_due, refresh_req[r].rfm_urgent,
                       refresh_req[r].rfm_bank, u_refresh.u_hot.u_lines.mem_q[r * 32 + g * 4 + k]);
            end
          end
        end
      end
      ROW_PRE: begin
        rank_any(r, "PRE");
        need(t_pre_rank[r], tim.ppd, "PRE to PRE (PPD)");
        close_bank(r, cmd.bg, cmd.bank, "PRE");
        t_pre[r][cmd.bg][cmd.bank] = cyc;
        t_pre_rank[r] = cyc;
      end
      ROW_PRESB, ROW_PREAB: begin
        rank_any(r, "PREsb/PREab");
        need(t_pre_rank[r], tim.ppd, "PRE to PRE (PPD)");
        for (int g = 0; g < MaxBankGroups; g++) begin
          for (int k = 0; k < MaxBanks; k++) begin
            if (cmd.op == ROW_PREAB || k == cmd.bank) begin
              if (open_b[r][g][k] && cyc - t_rd[r][g][k] <= longint'(tim.rtp) + 2) closes_near_rd++;
              close_bank(r, g, k, "PREsb/PREab");
            end
          end
        end
        t_pre_rank[r] = cyc;
      end
      ROW_REFAB, ROW_RFMAB: begin
        rank_any(r, "REFab/RFMab");
        for (int g = 0; g < MaxBankGroups; g++) begin
          for (int k = 0; k < MaxBanks; k++) begin
            bank_ready(r, g, k, "REFab/RFMab");
            need(t_refsb_b[r][g][k], tim.rfcsb, "REFab after REFsb (RFCSB)");
          end
        end
        if (cmd.op == ROW_REFAB) begin
          t_refab[r] = cyc;
          ref_count[r] += (rcfg.same_bank ? num_banks : 1);
          for (int k = 0; k < MaxBanks; k++) bank_refs[r][k] += 1;
        end else begin
          t_rfmab[r] = cyc;
        end
      end
      ROW_REFSB, ROW_RFMSB: begin
        rank_any(r, "REFsb/RFMsb");
        if (cmd.op == ROW_REFSB) need(t_refsb[r], tim.refsbrd, "REFsb to REFsb (REFSBRD)");
        for (int g = 0; g < MaxBankGroups; g++) begin
          bank_ready(r, g, cmd.bank, "REFsb/RFMsb");
          need(t_refsb_b[r][g][cmd.bank], tim.rfcsb, "REFsb after REFsb same bank (RFCSB)");
          if (cmd.op == ROW_REFSB) t_refsb_b[r][g][cmd.bank] = cyc;
          else t_rfmsb_b[r][g][cmd.bank] = cyc;
        end
        if (cmd.op == ROW_REFSB) begin
          t_refsb[r] = cyc;
          ref_count[r] += 1;
          bank_refs[r][cmd.bank] += 1;
        end
      end
      ROW_PDE, ROW_SRE: begin
        rank_any(r, "PDE/SRE");
        if (cmd.op == ROW_SRE) begin
          for (int g = 0; g < MaxBankGroups; g++) begin
            for (int k = 0; k < MaxBanks; k++) bank_ready(r, g, k, "SRE");
          end
          in_sr[r] = 1'b1;
        end else begin
          in_pd[r] = 1'b1;
        end
        t_pde[r] = cyc;
      end
      ROW_PDX: begin
        if (!in_pd[r]) violation("PDX outside power-down");
        need(t_pde[r], tim.cpded, "PDX after PDE (CPDED)");
        in_pd[r] = 1'b0;
        t_pdx[r] = cyc;
      end
      ROW_SRX: begin
        if (!in_sr[r]) violation("SRX outside self-refresh");
        need(t_pde[r], tim.cpded, "SRX after SRE (CPDED)");
        in_sr[r]     = 1'b0;
        t_srx[r]     = cyc;
        ref_count[r] = 0;
        ref_base[r]  = cyc;
        for (int k = 0; k < MaxBanks; k++) bank_refs[r][k] = 0;
      end
      default: ;
    endcase
  endtask

  // Column spacing from every earlier column command of the group
  task automatic check_col(input sched_col_t cmd);
    int r;
    int g;
    int k;
    int t;
    r = cmd.addr.rank;
    g = cmd.addr.bg;
    k = cmd.addr.bank;
    t = (cmd.op == COL_WR) ? 1 : 0;
    rank_any(r, "CAS");
    if (!open_b[r][g][k]) begin
      violation($sformatf("CAS to closed bank %0d/%0d/%0d", r, g, k));
    end else if (row_b[r][g][k] != int'(cmd.addr.row)) begin
      violation("CAS to a row that is not open");
    end
    need(t_act[r][g][k], tim.rcd, "CAS after ACT (RCD)");
    if (t == 0 && cyc - t_cas[r][g][0] == longint'(tim.ccd_l)) rd_pairs_at_ccd_l++;
    for (int r2 = 0; r2 < MaxRanks; r2++) begin
      for (int g2 = 0; g2 < MaxBankGroups; g2++) begin
        for (int p = 0; p < 2; p++) begin
          int spacing;
          if (r2 != r) begin
            spacing = tim.rtr;
            if (p == 0 && t == 1 && tim.rtw > spacing) spacing = tim.rtw;
          end else if (g2 == g) begin
            spacing = (p == 0 && t == 0) ? tim.ccd_l : (p == 1 && t == 1) ? tim.ccd_l_wr
                    : (p == 1) ? tim.wtr_l : tim.rtw;
          end else begin
            spacing = (p == t) ? tim.ccd_s : (p == 1) ? tim.wtr_s : tim.rtw;
          end
          need(t_cas[r2][g2][p], spacing, $sformatf("%s after %s (rank %0d bg %0d)", t ? "WR" : "RD",
               p ? "WR" : "RD", r2, g2));
        end
      end
    end
    // A column command to the bank of the last one of the other mode, at its minimum spacing
    if (turn && t == 0 && cyc - t_wr[r][g][k] == longint'(tim.wtr_l) && t_wr[r][g][k] > t_rd[r][g][k]) turn_pairs++;
    if (turn && t == 1 && cyc - t_rd[r][g][k] == longint'(tim.rtw) && t_rd[r][g][k] > t_wr[r][g][k]) turn_pairs++;
    t_cas[r][g][t] = cyc;
    if (t == 1) t_wr[r][g][k] = cyc;
    else t_rd[r][g][k] = cyc;

    // Auto-precharge at the earliest row slot that a PRE could take
    if (cmd.ap) begin
      longint when;
      when = t_act[r][g][k] + tim.ras;
      if (cyc + (t ? tim.wr : tim.rtp) > when) when = cyc + (t ? tim.wr : tim.rtp);
      open_b[r][g][k] = 1'b0;
      t_pre[r][g][k]  = when;
    end
    col_count++;
  endtask

  // Refresh owed never passes the postponement limit
  task automatic check_refresh();
    for (int r = 0; r < num_ranks; r++) begin
      longint owed;
      longint unit;
      longint limit;
      if (in_sr[r] || rank_sr[r]) continue;
      unit  = rcfg.same_bank ? num_banks : 1;
      limit = rcfg.postpone_max * unit;
      if (limit < unit) limit = unit;
      if (cyc < ref_base[r] + 4) continue;
      owed = ((cyc - ref_base[r] - 4) / longint'(tim.refi)) * unit - ref_count[r];
      if (owed > limit) begin
        violation($sformatf("rank %0d owes %0d refreshes, limit %0d", r, owed, limit));
        ref_count[r] += owed - limit;
      end

      // Every bank index on its own, which a returned REFsb must not leave behind
      if (rcfg.same_bank) begin
        for (int k = 0; k < num_banks; k++) begin
          owed = (cyc - ref_base[r] - 4) / longint'(tim.refi) - bank_refs[r][k];
          if (owed > longint'(rcfg.postpone_max)) begin
            violation($sformatf("rank %0d bank index %0d owes %0d refreshes, limit %0d", r, k, owed,
                                rcfg.postpone_max));
            bank_refs[r][k] += owed - longint'(rcfg.postpone_max);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Issue stage model: retire after the alert window, retry on request
  // ---------------------------------------------------------------------------

  typedef struct {
    longint     due;
    entry_id_t  entry;
    dram_addr_t addr;
    logic       valid;
  } retire_t;

  retire_t  col_pipe[$];
  phy_row_t row_pipe[$];
  longint   row_due[$];
  entry_id_t requeue_list[$];
  phy_row_t row_requeue_list[$];
  int       retry_phase;
  longint   retry_until;
  int       retries;
  int       quiesces;
  int       quiesce_held;

  // Data path model: write the step data some cycles after the read retired
  typedef struct {
    longint due;
    int     slot;
  } mdb_job_t;
  mdb_job_t mdb_jobs[$];

  // ---------------------------------------------------------------------------
  // Observation at the clock edge
  // ---------------------------------------------------------------------------

  task automatic observe_col();
    retire_t item;
    if (col_cmd.op == COL_NOP) return;
    if (pick_stop_q2) fail("column command after pick stop");
    if (col_cmd.op == COL_RD && returned_wr.size() != 0)
      fail($sformatf("RD issued while %0d returned writes wait", returned_wr.size()));
    if (col_cmd.op == COL_WR) begin
      returned_wr.delete((col_cmd.entry.maint ? 1024 : 0) + int'(col_cmd.entry.idx));
      wr_seen = 1'b1;
    end
    check_col(col_cmd);

    // Host commands carry no step kind, maintenance commands their step's
    if (!col_cmd.maint && col_cmd.kind != MNT_SCRUB_PATROL) begin
      fail($sformatf("host %s carries step kind %s", col_cmd.op.name(), col_cmd.kind.name()));
    end

    if (col_cmd.op == COL_RD && !col_cmd.maint) begin
      int s;
      s = col_cmd.slot;
      if (!rds[s].busy || rds[s].state != 0) fail($sformatf("RD for idle return slot %0d", s));
      else begin
        if (rds[s].addr != key(col_cmd.addr)) fail("RD address mismatch");
        if (rds[s].blocker >= 0 && wr_state[rds[s].blocker] == 0) fail("RD issued before its blocking write");
        if (cyc - rds[s].acc > worst_wait && !(park && col_cmd.addr.rank == 1)) begin
          worst_wait = cyc - rds[s].acc;
          worst_what = $sformatf("read rank %0d bg %0d bank %0d row %0d, accepted %0d", col_cmd.addr.rank,
                                 col_cmd.addr.bg, col_cmd.addr.bank, col_cmd.addr.row, rds[s].acc);
        end
        rds[s].state   = 1;
        rds[s].data_at = cyc + return_delay;
        if (switch_ranks && col_cmd.addr.rank == 1 && cyc - rds[s].acc > switch_host_wait) begin
          switch_host_wait = cyc - rds[s].acc;
        end
      end
      if (col_cmd.entry.write || col_cmd.entry.maint) fail("RD entry id");
    end else if (col_cmd.op == COL_RD) begin
      longint line;
      line = key(col_cmd.addr);
      if (!steps.exists(line) || steps[line].state != 0) fail("maintenance RD without a step");
      else begin
        if (steps[line].blocker >= 0 && wr_state[steps[line].blocker] == 0)
          fail("maintenance RD issued before its blocking write");
        if (col_cmd.kind != steps[line].kind) fail("maintenance RD step kind");
        if (switch_ranks && steps[line].kind == MNT_REBUILD && cyc - steps[line].acc > switch_walk_wait) begin
          switch_walk_wait = cyc - steps[line].acc;
        end
        steps[line].state = 1;
        steps[line].slot  = col_cmd.slot;
        step_of_slot[col_cmd.slot] = line;
        if (col_cmd.entry.idx >= EntryIdxWidth'(MaintReadDepth)) fail("maintenance read entry out of range");
        slot_of_mnt_rd[int'(col_cmd.entry.idx)] = col_cmd.slot;
      end
    end else if (col_cmd.op == COL_WR && !col_cmd.maint) begin
      int s;
      s = col_cmd.entry.idx;
      if (!wrs[s].busy || wrs[s].state != 0) fail($sformatf("WR for idle buffer slot %0d", s));
      else begin
        if (wrs[s].addr != key(col_cmd.addr)) fail("WR address mismatch");
        if (wrs[s].blocker >= 0 && wr_state[wrs[s].blocker] == 0) fail("WR issued before the older write");
        if (cyc - wrs[s].acc > worst_wait && !(park && col_cmd.addr.rank == 1)) begin
          worst_wait = cyc - wrs[s].acc;
          worst_what = $sformatf("write rank %0d bg %0d bank %0d row %0d, accepted %0d", col_cmd.addr.rank,
                                 col_cmd.addr.bg, col_cmd.addr.bank, col_cmd.addr.row, wrs[s].acc);
        end
        wrs[s].state = 1;
        wr_state[wrs[s].uid] = 1;
      end
      if (int'(col_cmd.slot) != s) fail("WR slot differs from entry");
    end else if (col_cmd.op == COL_WR) begin
      int     k;
      longint line;
      k = col_cmd.slot[MdbIdxWidth-1:0];
      if (!step_of_slot.exists(k)) fail("maintenance WR for unknown slot");
      else begin
        line = step_of_slot[k];
        if (steps[line].state != 3) fail("maintenance WR before its data");
        else begin
          if (steps[line].dirty) fail("maintenance WR issued for a dirty line");
          if (steps[line].skip) fail("maintenance WR issued for a UE scrub");
          if (key(col_cmd.addr) != line) fail("maintenance WR address");
          if (col_cmd.slot[SlotWidth-1] != steps[line].ue) fail("maintenance WR poison flag");
          if (col_cmd.kind != steps[line].kind) fail("maintenance WR step kind");
          steps[line].state = 4;
          wr_state[steps[line].uid] = 1;
        end
      end
      if (col_cmd.entry.idx >= EntryIdxWidth'(MaintWriteDepth)) fail("maintenance write entry out of range");
      slot_of_mnt_wr[int'(col_cmd.entry.idx)] = k;
      mdb_rd_pending = 1'b1;
      mdb_rd_expect  = k;
    end
    if (switch_ranks && cyc >= run_cycles / 4) begin
      switch_cols++;
      if (col_cmd.maint && col_cmd.kind == MNT_REBUILD) switch_walk_cols++;
    end
    item.due   = cyc + 1 + (col_cmd.entry.write ? alert_window : ca_window);
    item.entry = col_cmd.entry;
    item.addr  = col_cmd.addr;
    item.valid = 1'b1;
    col_pipe.push_back(item);
  endtask

  logic mdb_rd_pending;
  int   mdb_rd_expect;
  logic mdb_rd_check;
  int   mdb_rd_check_slot;


  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  longint seq_pos;
  longint wr_pos;
  longint hot[16];

  // Sequential mix as the top level runs it: per group one reading port and one writing port,
  // the writes two banks ahead of the reads. A read holds its return slot (quota 32) until its
  // line has gone out on R, return_delay cycles after the RD at the earliest, in acceptance
  // order and one line every two cycles. The writing port sends one line every two cycles.
  // With +hold the same slot model applies to the other modes.
  localparam int MaxMixPorts = 4;
  int mix_ports;
  int mix_quota;
  int r_period;
  int w_period;
  bit mix;
  bit hold;
  int return_delay;
  int r_queue[MaxMixPorts][$];
  int next_rd_port;

  task automatic drain_r();
    for (int p = 0; p < mix_ports; p++) begin
      if ((cyc % r_period) == 0 && r_queue[p].size() > 0) begin
        int s;
        s = r_queue[p][0];
        if (rds[s].state == 2 && rds[s].data_at <= cyc) begin
          rds[s].busy = 1'b0;
          void'(r_queue[p].pop_front());
        end
      end
    end
  endtask

  function automatic bit mix_read_room();
    return r_queue[next_rd_port].size() < mix_quota;
  endfunction

  function automatic dram_addr_t random_addr();
    dram_addr_t a;
    a      = '0;
    a.rank = RankWidth'($urandom % num_ranks);
    a.bg   = BgWidth'($urandom % num_bgs);
    a.bank = BankWidth'($urandom % num_banks);
    a.row  = RowWidth'($urandom % 64);
    a.col  = ColWidth'($urandom % 128);
    if (hot_lines > 0 && ($urandom % 4) == 0) begin
      a = dram_addr_t'(hot[$urandom % hot_lines]);
    end
    return a;
  endfunction

  function automatic dram_addr_t urgent_addr();
    dram_addr_t a;
    a      = '0;
    a.bank = BankWidth'($urandom % 4);
    a.row  = RowWidth'($urandom % 3);
    a.col  = ColWidth'($urandom % 128);
    return a;
  endfunction

  // No ACT to a bank index that an urgent REF or RFM of its rank has covered for the two cycles
  // before, the time the rank block takes to reach the pick
  task automatic check_urgent_cover();
    bit [MaxRanks-1:0][MaxBanks-1:0] now;
    now = '0;
    for (int r = 0; r < MaxRanks; r++) begin
      for (int k = 0; k < MaxBanks; k++) begin
        if (refresh_req[r].ref_urgent && (!refresh_req[r].ref_same_bank || refresh_req[r].ref_bank == k))
          now[r][k] = 1'b1;
        if (refresh_req[r].rfm_urgent && (!refresh_req[r].rfm_same_bank || refresh_req[r].rfm_bank == k))
          now[r][k] = 1'b1;
      end
      if (refresh_req[r].ref_urgent && refresh_req[r].rfm_urgent && refresh_req[r].ref_same_bank
          && refresh_req[r].rfm_same_bank && refresh_req[r].ref_bank != refresh_req[r].rfm_bank) begin
        urgent_beside++;
      end
    end
    if (row_cmd.op == ROW_ACT && urgent_prev1[row_cmd.rank][row_cmd.bank]
        && urgent_prev2[row_cmd.rank][row_cmd.bank]) begin
      fail($sformatf("ACT to rank %0d bg %0d bank %0d row %0d, whose bank index an urgent REF or RFM covers",
                     row_cmd.rank, row_cmd.bg, row_cmd.bank, row_cmd.row));
    end
    urgent_prev2 = urgent_prev1;
    urgent_prev1 = now;
  endtask

  function automatic dram_addr_t seq_addr(input longint i);
    dram_addr_t a;
    longint     rest;
    a      = '0;
    a.bg   = BgWidth'(i % num_bgs);
    rest   = i / num_bgs;
    a.col  = ColWidth'(rest % 128);
    rest   = rest / 128;
    a.bank = BankWidth'(rest % num_banks);
    rest   = rest / num_banks;
    a.rank = RankWidth'(rest % num_ranks);
    rest   = rest / num_ranks;
    a.row  = RowWidth'(rest);
    return a;
  endfunction

  bit generating;

  task automatic drive_inputs();
    dram_addr_t a;
    int         free_slot;
    bit         special;
    bit         special_due;
    dram_addr_t special_addr;

    rd_req_valid      = 1'b0;
    rd_line_now       = -1;
    wr_req_valid      = 1'b0;
    mnt_req_valid     = 1'b0;
    mdb_wr_valid      = 1'b0;
    rd_retire_valid   = 1'b0;
    wr_retire_valid   = 1'b0;
    col_requeue_valid = 1'b0;
    banks_closed      = 1'b0;
    row_retire        = '0;
    row_requeue       = '0;
    mdb_rd_en         = 1'b0;

    // Retirement, or a retry that returns everything in the window
    if (retry_phase == 0 && generating && ((retry_rate > 0 && ($urandom % retry_rate) == 0)
                                        || (retry_write && wr_seen && ($urandom % 64) == 0))) begin
      retry_phase = 1;
      retry_until = cyc + 3;
      retries++;
    end
    pick_stop = retry_phase != 0;
    wr_seen = 1'b0;
    if (retry_phase == 1 && cyc >= retry_until) begin
      while (col_pipe.size() > 0) begin
        requeue_list.push_back(col_pipe[0].entry);
        col_pipe.pop_front();
      end
      while (row_pipe.size() > 0) begin
        if (row_pipe[0].op inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB, ROW_RFMSB}) row_requeue_list.push_back(row_pipe[0]);
        row_pipe.pop_front();
        void'(row_due.pop_front());
      end
      retry_phase = 2;
    end
    if (retry_phase == 2) begin
      if (requeue_list.size() > 0) begin
        col_requeue_valid = 1'b1;
        col_requeue       = requeue_list.pop_front();
        requeue_entry(col_requeue);
      end
      if (row_requeue_list.size() > 0) begin
        row_requeue = row_requeue_list.pop_front();
        if (row_requeue.op == ROW_REFSB || row_requeue.op == ROW_REFAB) begin
          ref_count[row_requeue.rank] -= (row_requeue.op == ROW_REFAB && rcfg.same_bank) ? num_banks : 1;
          for (int k = 0; k < MaxBanks; k++) begin
            if (row_requeue.op == ROW_REFAB || k == row_requeue.bank) bank_refs[row_requeue.rank][k] -= 1;
          end
        end
      end
      if (requeue_list.size() == 0 && row_requeue_list.size() == 0) begin
        retry_phase = 3;
      end
    end else if (retry_phase == 3) begin
      banks_closed = 1'b1;
      for (int r = 0; r < MaxRanks; r++) begin
        if (in_pd[r] || in_sr[r]) continue;
        for (int g = 0; g < MaxBankGroups; g++) begin
          for (int k = 0; k < MaxBanks; k++) begin
            if (open_b[r][g][k]) begin
              open_b[r][g][k] = 1'b0;
              t_pre[r][g][k]  = cyc;
            end
          end
        end
      end
      retry_phase = 0;
    end else begin
      // Reads and writes retire out of order with each other, each kind in issue order
      begin
        int first_rd;
        int first_wr;
        bit rd_held;
        first_rd = -1;
        first_wr = -1;
        rd_held  = 1'b0;
        foreach (col_pipe[i]) begin
          if (col_pipe[i].entry.write && first_wr < 0) first_wr = i;
          if (!col_pipe[i].entry.write && first_rd < 0) first_rd = i;
        end

        // A read retires no earlier than an older unretired write of its line, as in sf_issue
        for (int i = 0; i < first_rd; i++) begin
          if (col_pipe[i].entry.write && col_pipe[i].addr == col_pipe[first_rd].addr) rd_held = 1'b1;
        end
        if (first_wr >= 0 && col_pipe[first_wr].due <= cyc) begin
          wr_retire_valid = 1'b1;
          wr_retire       = col_pipe[first_wr].entry;
          complete_entry(wr_retire);
        end
        if (first_rd >= 0 && !rd_held && col_pipe[first_rd].due <= cyc) begin
          rd_retire_valid = 1'b1;
          rd_retire       = col_pipe[first_rd].entry;
          complete_entry(rd_retire);
        end
        if (rd_retire_valid && wr_retire_valid) begin
          col_pipe.delete((first_rd > first_wr) ? first_rd : first_wr);
          col_pipe.delete((first_rd > first_wr) ? first_wr : first_rd);
        end else if (rd_retire_valid) begin
          col_pipe.delete(first_rd);
        end else if (wr_retire_valid) begin
          col_pipe.delete(first_wr);
        end
      end
      if (row_pipe.size() > 0 && row_due[0] <= cyc) begin
        row_retire = row_pipe.pop_front();
        void'(row_due.pop_front());
        retire_row_model(row_retire);
      end
    end

    // Buffer read of the issue stage for a maintenance write
    if (mdb_rd_pending) begin
      mdb_rd_en         = 1'b1;
      mdb_rd_slot       = MdbIdxWidth'(mdb_rd_expect);
      mdb_rd_pending    = 1'b0;
      mdb_rd_check      = 1'b1;
      mdb_rd_check_slot = mdb_rd_expect;
    end

    // Host write, then the write-back and the read and step of this cycle
    if (hold) drain_r();
    if (generating && wr_req_ready && ($urandom % 100) < wr_rate && (!mix || (cyc % w_period) == 0)) begin
      free_slot = -1;
      for (int i = 0; i < WriteDepth; i++) begin
        int s;
        s = (i + int'($urandom % WriteDepth)) % WriteDepth;
        if (!wrs[s].busy && free_slot < 0) free_slot = s;
      end
      if (free_slot >= 0) begin
        if (mix || aged) begin
          a = seq_addr(wr_pos);
          wr_pos++;
        end else if (mode == "seq") begin
          a = seq_addr(seq_pos);
          seq_pos++;
        end else if (collide && waiting.size() > 0 && ($urandom % 8) == 0) begin
          a = dram_addr_t'(waiting[$urandom % waiting.size()]);
          collide_writes++;
        end else begin
          a = random_addr();
          if (turn) begin
            a.bg  = BgWidth'(3);
            a.row = RowWidth'($urandom % 2);
          end
          if (urgent) a = urgent_addr();
        end
        wr_req_valid       = 1'b1;
        wr_req.addr        = a;
        wr_req.slot        = WdbIdxWidth'(free_slot);
        wr_req.port        = '0;
        wrs[free_slot].busy    = 1'b1;
        wrs[free_slot].state   = 0;
        wrs[free_slot].addr    = key(a);
        wrs[free_slot].acc     = cyc;
        wrs[free_slot].uid     = next_uid;
        wrs[free_slot].blocker = last_write.exists(key(a)) ? last_write[key(a)] : -1;
        wr_state[next_uid]     = 0;
        last_write[key(a)]     = next_uid;
        if (last_host_wr_acc.exists(key(a))) prev_host_wr_acc[key(a)] = last_host_wr_acc[key(a)];
        last_host_wr_acc[key(a)] = cyc;
        next_uid++;
        writes_sent++;
      end
    end

    // Maintenance data arrives
    if (mdb_jobs.size() > 0 && mdb_jobs[0].due <= cyc) begin
      mdb_job_t job;
      longint   line;
      job  = mdb_jobs.pop_front();
      line = step_of_slot[job.slot];
      mdb_wr_valid = 1'b1;
      mdb_wr_slot  = MdbIdxWidth'(job.slot);
      for (int w = 0; w < LineWidth / 32; w++) mdb_wr_data[w*32 +: 32] = $urandom;
      mdb_wr_ue    = ($urandom % 8) == 0;
      steps[line].data  = mdb_wr_data;
      steps[line].ue    = mdb_wr_ue;
      steps[line].skip  = mdb_wr_ue && steps[line].kind != MNT_REBUILD;
      steps[line].state = 3;
      if (wrap && line == wrap_line) wrap_arrival = cyc;
      if (steps[line].skip) begin
        steps[line].expect_result = MNT_UE;
      end else begin
        waiting.push_back(line);
      end
    end

    if (collide && generating && waiting.size() > 0
        && (collide_drain ? u_sched.write_mode_next : ($urandom % 4) == 0)) begin
      collide_due  = 1'b1;
      collide_line = waiting[0];
    end

    if (!generating) return;

    // The fresh, behind and switch modes choose their reads themselves
    special = fresh || behind || switch_ranks;
    special_due = 1'b0;
    if (special && rd_req_ready) special_read(special_due, special_addr);

    if (rd_req_ready && (special ? special_due : (collide_due || ($urandom % 100) < rd_rate))
        && (!hold || mix_read_room())) begin
      free_slot = -1;
      for (int i = 0; i < RrbDepth; i++) begin
        int s;
        s = (i + int'($urandom % RrbDepth)) % RrbDepth;
        if (!rds[s].busy && free_slot < 0) free_slot = s;
      end
      if (free_slot >= 0) begin
        if (special) begin
          a = special_addr;
        end else if (collide_due) begin
          a = dram_addr_t'(collide_line);
          collisions++;
        end else if (mode == "seq" || mix || aged || wrap) begin
          a = seq_addr(seq_pos);
          seq_pos++;
        end else begin
          a = random_addr();
          if (onebg || turn) begin
            a.bg  = BgWidth'(3);
            a.row = RowWidth'($urandom % 2);
          end
          if (urgent) a = urgent_addr();
        end
        rd_req_valid  = 1'b1;
        rd_line_now   = key(a);
        rd_slot_now   = free_slot;
        rd_req.addr   = a;
        rd_req.slot   = RrbIdxWidth'(free_slot);
        rd_req.port   = '0;
        rds[free_slot].busy    = 1'b1;
        rds[free_slot].state   = 0;
        rds[free_slot].addr    = key(a);
        rds[free_slot].acc     = cyc;
        rds[free_slot].blocker = last_write.exists(key(a)) ? last_write[key(a)] : -1;
        if (hold) begin
          r_queue[next_rd_port].push_back(free_slot);
          next_rd_port = (next_rd_port + 1) % mix_ports;
        end
        reads_sent++;
      end
    end
    collide_due = 1'b0;

    if (wrap) begin
      // A rebuild step, whose line is written back even when it reads uncorrectable. Its row is
      // far above the host reads.
      if (wrap_line < 0 && mnt_req_ready) begin
        a     = seq_addr(0);
        a.row = RowWidth'(1000);
        offer_step(a, MNT_REBUILD);
        wrap_line = key(a);
      end
    end else if (behind_mnt_due) begin
      // The maintenance read of a behind pair, with the host read to follow in the next cycle
      behind_mnt_due = 1'b0;
      if (mnt_req_ready && !steps.exists(key(behind_mnt))) begin
        offer_step(behind_mnt, MNT_SCRUB_PATROL);
        behind_second_due = 1'b1;
        behind_pairs++;
      end
    end else if (mnt_req_ready && mnt_rate > 0 && ($urandom % 100) < mnt_rate) begin
      a = random_addr();
      if (switch_ranks) a.rank = RankWidth'(1);
      if (!steps.exists(key(a))) offer_step(a, switch_ranks ? MNT_REBUILD : mnt_kind_e'($urandom % 3));
    end
  endtask

  // Reads of the fresh, behind and switch modes
  task automatic special_read(output bit due, output dram_addr_t a);
    int g;
    int k;
    a   = '0;
    due = 1'b0;
    if (fresh) begin
      // Banks in turn, each on one row, so a read meets its bank idle and open
      if (($urandom % 100) >= rd_rate) return;
      a.bg   = BgWidth'(seq_pos % num_bgs);
      a.bank = BankWidth'((seq_pos / num_bgs) % num_banks);
      a.row  = RowWidth'(1);
      a.col  = ColWidth'((seq_pos / (num_bgs * num_banks)) % 128);
      seq_pos++;
      due = 1'b1;
    end else if (switch_ranks) begin
      // Row hits in rank 0, and one read in 50 to a random bank of rank 1
      if ((seq_pos % 50) == 49) begin
        a      = random_addr();
        a.rank = RankWidth'(1);
      end else begin
        a      = seq_addr(seq_pos);
        a.rank = '0;
      end
      seq_pos++;
      due = 1'b1;
    end else if (behind_second_due) begin
      a                 = behind_second;
      behind_second_due = 1'b0;
      due               = 1'b1;
    end else if (cyc >= behind_due && !behind_mnt_due) begin
      // Every 20 cycles the next bank: a miss, then a hit to its open row one cycle later. A
      // closed bank gets a read that opens it for its next turn.
      behind_due = cyc + 20;
      g = behind_bank % num_bgs;
      k = (behind_bank / num_bgs) % num_banks;
      behind_bank++;
      a.bg   = BgWidth'(g);
      a.bank = BankWidth'(k);
      a.col  = ColWidth'($urandom % 128);
      if (!open_b[0][g][k]) begin
        a.row = RowWidth'(7);
        due   = 1'b1;
      end else begin
        a.row             = RowWidth'((row_b[0][g][k] + 1) % 64);
        behind_second     = a;
        behind_second.row = RowWidth'(row_b[0][g][k]);
        behind_second.col = ColWidth'($urandom % 128);
        if (behind_pairs % 2 == 1) begin
          behind_mnt     = a;
          behind_mnt_due = 1'b1;
        end else begin
          behind_second_due = 1'b1;
          behind_pairs++;
          due = 1'b1;
        end
      end
    end
  endtask

  // Fresh row hits taken and cycles held for a rank switch, from the pick itself
  always @(posedge clk) begin
    if (rst_n && u_sched.u_pick.fresh_hit_take && u_sched.u_pick.col_pick_o.valid) fresh_hits++;
    if (rst_n && u_sched.u_pick.col_switch_hold) switch_holds++;
  end

  task automatic offer_step(input dram_addr_t a, input mnt_kind_e kind);
    step_t st;
    mnt_req_valid = 1'b1;
    mnt_req.addr  = a;
    mnt_req.kind  = kind;
    st.state      = 0;
    st.acc        = cyc;
    st.slot       = -1;
    st.blocker    = last_write.exists(key(a)) ? last_write[key(a)] : -1;
    st.dirty      = 1'b0;
    st.ue         = 1'b0;
    st.skip       = 1'b0;
    st.kind       = kind;
    st.uid        = -1;
    st.data       = '0;
    st.expect_result = MNT_WRITTEN;
    steps[key(a)] = st;
    steps_sent++;
  endtask

  // REF and RFM reduce the activation counts when they retire, and an RFM clears the row counts
  task automatic retire_row_model(input phy_row_t cmd);
    int cut;
    bit rfm;
    if (!(cmd.op inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB, ROW_RFMSB})) return;
    rfm = cmd.op inside {ROW_RFMAB, ROW_RFMSB};
    cut = rfm ? rcfg.raa_imt : rcfg.raa_ref_dec;
    for (int g = 0; g < MaxBankGroups; g++) begin
      for (int k = 0; k < MaxBanks; k++) begin
        if (cmd.op inside {ROW_REFAB, ROW_RFMAB} || k == cmd.bank) begin
          raa[cmd.rank][g][k] = (raa[cmd.rank][g][k] > cut) ? raa[cmd.rank][g][k] - cut : 0;
          if (rfm) begin
            longint base;
            base = longint'(cmd.rank * MaxBankGroups * MaxBanks + g * MaxBanks + k) << 20;
            foreach (row_acts[key]) begin
              if ((key >> 20) == (base >> 20)) row_acts[key] = 0;
            end
          end
        end
      end
    end
  endtask

  // Power-down and pull-in are for ranks with nothing queued. A request accepted two cycles
  // before the command can't have been seen yet, anything older must have been.
  localparam int IdleSeen = 3;

  int pde_count;
  int pullin_count;

  task automatic check_rank_idle(input logic [RankWidth-1:0] rank, input string what);
    dram_addr_t a;
    for (int s = 0; s < RrbDepth; s++) begin
      a = dram_addr_t'(rds[s].addr);
      if (rds[s].busy && rds[s].state == 0 && a.rank == rank && cyc - rds[s].acc >= IdleSeen)
        fail($sformatf("%s to rank %0d with a read accepted %0d cycles ago", what, rank, cyc - rds[s].acc));
    end
    for (int s = 0; s < WdbDepth; s++) begin
      a = dram_addr_t'(wrs[s].addr);
      if (wrs[s].busy && wrs[s].state == 0 && a.rank == rank && cyc - wrs[s].acc >= IdleSeen)
        fail($sformatf("%s to rank %0d with a write accepted %0d cycles ago", what, rank, cyc - wrs[s].acc));
    end
    foreach (steps[line]) begin
      a = dram_addr_t'(line);
      if (steps[line].state == 0 && a.rank == rank && cyc - steps[line].acc >= IdleSeen)
        fail($sformatf("%s to rank %0d with a maintenance read accepted %0d cycles ago", what, rank,
                       cyc - steps[line].acc));
    end
  endtask

  // A REF with nothing owed, away from an interval boundary where the two counts may differ
  function automatic bit pulled_in(input logic [RankWidth-1:0] rank);
    longint owed;
    longint phase;
    longint unit;
    if (cyc < ref_base[rank] + 4) return 1'b0;
    unit  = rcfg.same_bank ? num_banks : 1;
    owed  = ((cyc - ref_base[rank] - 4) / longint'(tim.refi)) * unit - ref_count[rank];
    phase = (cyc - ref_base[rank] - 4) % longint'(tim.refi);
    return owed <= 0 && phase >= 8 && phase < longint'(tim.refi) - 8;
  endfunction

  // Retirement effects on the request records
  task automatic complete_entry(input entry_id_t e);
    if (!e.write && !e.maint) begin
      int s;
      s = rd_slot_of_entry[e.idx];
      if (s < 0 || !rds[s].busy || rds[s].state != 1) fail("retire of a read that is not issued");
      else begin
        if (hold) rds[s].state = 2;
        else rds[s].busy = 1'b0;
        reads_done++;
      end
      rd_slot_of_entry[e.idx] = -1;
    end else if (!e.write) begin
      longint line;
      int     slot;
      slot = slot_of_mnt_rd[int'(e.idx)];
      line = step_of_slot[slot];
      steps[line].state = 2;
      mdb_jobs.push_back('{due: cyc + 2 + ($urandom % 8), slot: slot});
    end else if (!e.maint) begin
      wr_state[wrs[e.idx].uid] = 2;
      wrs[e.idx].state = 2;
      wrs[e.idx].freed_pending = 1'b1;
    end else begin
      longint line;
      line = step_of_slot[slot_of_mnt_wr[int'(e.idx)]];
      wr_state[steps[line].uid] = 2;
    end
  endtask

  task automatic requeue_entry(input entry_id_t e);
    if (!e.write && !e.maint) begin
      int s;
      s = rd_slot_of_entry[e.idx];
      if (s >= 0) rds[s].state = 0;
      rd_slot_of_entry[e.idx] = -1;
    end else if (!e.write) begin
      steps[step_of_slot[slot_of_mnt_rd[int'(e.idx)]]].state = 0;
    end else if (!e.maint) begin
      wrs[e.idx].state = 0;
      wr_state[wrs[e.idx].uid] = 0;
      returned_wr[int'(e.idx)] = 1'b1;
    end else begin
      longint line;
      line = step_of_slot[slot_of_mnt_wr[int'(e.idx)]];
      steps[line].state = 3;
      wr_state[steps[line].uid] = 0;
      returned_wr[1024 + int'(e.idx)] = 1'b1;
    end
  endtask

  int rd_slot_of_entry[ReadQueueDepth];

  // Writes returned by a retry and not yet issued again, by {maint, idx}
  bit returned_wr[int];
  bit wr_seen;

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
    end
  end

  // A batch drains the oldest waiting write-back in the cycle that ends here. We decide from our own
  // record of host writes whether it is dirty: any host write accepted after the step and at
  // least one cycle before the drain, which puts it in the enqueue stage no later than the drain.
  task automatic observe_drain();
    longint line;
    longint last;
    if (!u_sched.u_maint.wb_valid_o) return;
    if (waiting.size() == 0) begin
      fail("write-back drained with none waiting");
      return;
    end
    line = waiting.pop_front();
    if (step_of_slot[int'(u_sched.u_maint.wb_slot_o)] != line) fail("write-back drained out of arrival order");
    if (enq_read_line_q == line) drain_collisions++;
    last = -1;
    if (last_host_wr_acc.exists(line)) begin
      last = last_host_wr_acc[line];
      if (last >= cyc) last = prev_host_wr_acc.exists(line) ? prev_host_wr_acc[line] : -1;
    end
    steps[line].dirty = last > steps[line].acc;
    if (steps[line].dirty) begin
      steps[line].expect_result = MNT_DIRTY;
    end else begin
      steps[line].uid           = next_uid;
      wr_state[next_uid]        = 0;
      last_write[line]          = next_uid;
      // A host read of the line in the enqueue stage, or accepted in this cycle, is younger
      if (enq_read_line_q == line) rds[enq_read_slot_q].blocker = next_uid;
      if (enq_read_line_q == line) met_writeback[next_uid] = 1'b1;
      if (rd_line_now == line) rds[rd_slot_now].blocker = next_uid;
      next_uid++;
      steps[line].expect_result = steps[line].ue ? MNT_UE : MNT_WRITTEN;
    end
  endtask

  // A batch can end before the WR of a write-back it took, which then waits for the next batch.
  // A read that met that write-back in the enqueue stage must wait for it through the read phase.
  task automatic check_left_behind();
    if (write_mode_seen_q && !u_sched.write_mode_q) begin
      foreach (met_writeback[uid]) begin
        if (wr_state[uid] == 0) met_left_behind++;
      end
      met_writeback.delete();
    end
    write_mode_seen_q = u_sched.write_mode_q;
  endtask

  task automatic on_edge();
    // Commands presented in the cycle that ends here
    if (col_cmd.op == COL_RD && !col_cmd.maint) begin
      rd_slot_of_entry[col_cmd.entry.idx] = col_cmd.slot;
    end
    observe_col();
    observe_drain();
    check_left_behind();
    check_urgent_cover();
    if (aged) check_read_phase();
    if (wrap) check_wrap();
    // Write batches started by the write-back trigger alone, with reads eligible and nothing over age
    if (!u_sched.u_mode.write_mode_q && u_sched.u_mode.switch_mode && u_sched.u_mode.wb_due
        && !u_sched.u_mode.host_due && !u_sched.u_mode.wr_aged && !u_sched.u_mode.trickle
        && u_sched.u_mode.rd_elig_open) begin
      trigger_batches++;
    end
    if (row_cmd.op == ROW_PDE) begin
      check_rank_idle(row_cmd.rank, "PDE");
      pde_count++;
    end else if (row_cmd.op inside {ROW_REFAB, ROW_REFSB} && pulled_in(row_cmd.rank)) begin
      check_rank_idle(row_cmd.rank, "pulled-in REF");
      pullin_count++;
    end
    if (row_cmd.op != ROW_NOP) begin
      if (pick_stop_q2) fail("row command after pick stop");
      check_row(row_cmd);
      row_pipe.push_back(row_cmd);
      row_due.push_back(cyc + 1 + ca_window);
    end

    if (mdb_rd_check_q) begin
      longint line;
      line = step_of_slot[mdb_rd_check_slot_q];
      if (mdb_rd_data != steps[line].data) fail("maintenance buffer data");
    end
    mdb_rd_check_q      = mdb_rd_en;
    mdb_rd_check_slot_q = mdb_rd_check_slot;

    if (wdb_free_valid) begin
      int s;
      s = wdb_free_slot;
      if (!wrs[s].freed_pending) fail($sformatf("buffer slot %0d returned twice or early", s));
      wrs[s].busy          = 1'b0;
      wrs[s].freed_pending = 1'b0;
      writes_done++;
    end

    if (mnt_done_valid) begin
      longint line;
      line = key(mnt_done.addr);
      if (!steps.exists(line)) fail("maintenance result for an unknown line");
      else begin
        if (mnt_done.result != steps[line].expect_result)
          fail($sformatf("maintenance result %s, expected %s", mnt_done.result.name(),
                         steps[line].expect_result.name()));
        if (steps[line].state < 3) fail("maintenance result before the data");
        step_of_slot.delete(steps[line].slot);
        steps.delete(line);
        steps_done++;
      end
    end

    if (enable) check_refresh();
    enq_read_line_q = rd_line_now;
    enq_read_slot_q = rd_slot_now;
    pick_stop_q2 = pick_stop;
    if (debug && cyc % 500 == 0) show_stuck();
  endtask

  // A read phase that ends while reads wait past the age cap must have sent four minimum batches.
  // Reads and writes go to different lines here, so every waiting read is eligible.
  task automatic check_read_phase();
    bit over_age;
    if (col_cmd.op == COL_RD) aged_phase_reads++;
    if (col_cmd.op != COL_WR) return;
    if (aged_phase_reads > 0) begin
      over_age = 1'b0;
      for (int s = 0; s < RrbDepth; s++) begin
        if (rds[s].busy && rds[s].state == 0 && cyc - rds[s].acc > longint'(scfg.age_cap) + 64) begin
          over_age = 1'b1;
        end
      end
      aged_phases++;
      if (over_age && aged_phase_reads < 4 * int'(scfg.min_batch)) begin
        aged_short_phases++;
        if (aged_short_phases <= 3) begin
          $display("SHORT cyc %0d read phase of %0d reads with over-age reads waiting", cyc,
                   aged_phase_reads);
        end
      end
    end
    aged_phase_reads = 0;
  endtask

  // Self-refresh of rank 0 from the step's RD until its write-back has waited wrap_hold cycles.
  // The host reads start with the self-refresh request, so they are queued before the data.
  task automatic drive_wrap();
    if (wrap_phase == 0 && wrap_line >= 0 && steps.exists(wrap_line) && steps[wrap_line].state != 0) begin
      scfg.sr_req[0] = 1'b1;
      rd_rate        = 100;
      wrap_phase     = 1;
    end else if (wrap_phase == 1 && wrap_arrival >= 0 && cyc - wrap_arrival >= longint'(wrap_hold)) begin
      if (!in_sr[0]) fail("rank 0 not in self-refresh at the end of the hold");
      if (waiting.size() != 1 || waiting[0] != wrap_line) begin
        fail($sformatf("%0d write-backs waiting at the end of the hold, expected the step's alone",
                       waiting.size()));
      end
      scfg.sr_req[0] = 1'b0;
      wrap_release   = cyc;
      wrap_phase     = 2;
    end
  endtask

  // After SRX the read phase may end once it has sent min_batch column commands, or four times
  // that while over-age reads wait. By then the held write-back is over the age cap, so write
  // mode must follow within two cycles. The mode unit counts the RD at the end of its cycle and
  // the mode register turns at the end of the next.
  localparam int WrapTurnLimit = 2;

  task automatic check_wrap();
    bit     over_age;
    longint age;
    if (wrap_phase == 4) return;
    if (u_sched.write_mode_q) begin
      wrap_turn = cyc;
      if (wrap_phase < 3) fail("write mode before the read phase had sent its minimum batches");
      else if (cyc - wrap_allowed > WrapTurnLimit) fail_wrap_late();
      wrap_phase = 4;
      return;
    end
    if (col_cmd.op == COL_RD && wrap_phase < 3) begin
      wrap_phase_reads++;
      over_age = 1'b0;
      for (int s = 0; s < RrbDepth; s++) begin
        if (rds[s].busy && rds[s].state == 0 && cyc - rds[s].acc > longint'(scfg.age_cap)) over_age = 1'b1;
      end
      if (wrap_phase == 2 && wrap_phase_reads >= (over_age ? 4 : 1) * int'(scfg.min_batch)) begin
        wrap_allowed = cyc;
        wrap_phase   = 3;
        // The run tests the wrap only if the stamp difference alone would look young here
        age = cyc - wrap_arrival;
        if (age < 65536 || (age % 65536) >= longint'(scfg.age_cap)) begin
          fail($sformatf("write-back age %0d when read mode may end, wanted 65536 to 65536 + %0d",
                         age, scfg.age_cap));
        end
      end
    end
    if (wrap_phase == 3 && cyc - wrap_allowed > WrapTurnLimit) fail_wrap_late();
  endtask

  bit wrap_late;

  task automatic fail_wrap_late();
    if (wrap_late) return;
    wrap_late = 1'b1;
    fail($sformatf("no write mode within %0d cycles after read mode may end, with the write-back %0d cycles old",
                   WrapTurnLimit, wrap_allowed - wrap_arrival));
  endtask

  // Debug view of reads that wait far beyond the age cap
  task automatic show_stuck();
    $display("MODE cyc %0d write_mode %0d batch %0d wr_pend %0d rd_elig %0d wr_elig %0d rd_aged %0d wr_aged %0d host_left %0d",
             cyc, u_sched.u_mode.write_mode_q, u_sched.u_mode.batch_q, u_sched.wr_pend_count, u_sched.rd_any_elig,
             u_sched.wr_any_elig, u_sched.rd_host_aged, u_sched.u_mode.wr_aged, u_sched.u_mode.host_left_q);
    for (int r = 0; r < MaxRanks; r++) begin
      $display("RANK cyc %0d rank %0d pd %0d sr %0d any %0d exit %0d act %0d pre %0d busy %0d due %0d urgent %0d pullin %0d rfm %0d/%0d blk_act %0d blk_cas %0d cmd %0d lvl %0d all_closed %0d preab_ok %0d",
               cyc, r, u_sched.u_ctrl.u_rank.in_pd_q[r], u_sched.u_ctrl.u_rank.in_sr_q[r], u_sched.u_bank.any_rank_q[r],
               u_sched.u_bank.exit_rank_q[r], u_sched.u_bank.act_rank_q[r], u_sched.u_bank.pre_rank_q[r],
               u_sched.u_ctrl.rank_busy[r], refresh_req[r].ref_due, refresh_req[r].ref_urgent, refresh_req[r].ref_pullin,
               refresh_req[r].rfm_due, refresh_req[r].rfm_urgent, u_sched.blk_act_rank[r], u_sched.blk_cas_rank[r],
               u_sched.rank_cmd[r].op, u_sched.rank_level[r], u_sched.all_closed[r], u_sched.preab_ok[r]);
    end
    for (int e = 0; e < NumWrEntriesTb; e++) begin
      if (debug_writes && u_sched.u_sides.u_wr_queue.valid_q[e] && !u_sched.u_sides.u_wr_queue.issued_q[e]) begin
        dram_addr_t a;
        int b;
        a = u_sched.u_sides.u_wr_queue.addr_q[e];
        b = {a.rank, a.bg, a.bank};
        $display("WRQ cyc %0d entry %0d r%0d g%0d b%0d row %0d blk %0d/%0d/%0d hit %0d age %0d open %0d row %0d colrdy %0d rowrdy %0d act_ok %0d pre_ok %0d col_ok %0d",
                 cyc, e, a.rank, a.bg, a.bank, a.row, u_sched.u_sides.u_wr_queue.blk_valid_q[e],
                 u_sched.u_sides.u_wr_queue.blk_issued_q[e], u_sched.u_sides.u_wr_queue.blk_idx_q[e], u_sched.u_sides.u_wr_queue.hit_q[e],
                 u_sched.u_sides.u_wr_queue.age_q[e], u_sched.u_bank.open_q[b], u_sched.u_bank.row_q[b],
                 u_sched.u_sides.u_wr_queue.col_ready_o[e], u_sched.u_sides.u_wr_queue.row_ready_o[e], u_sched.u_bank.act_ok_o[b],
                 u_sched.u_bank.pre_ok_o[b], u_sched.u_bank.col_ok_wr_o[b]);
      end
    end
    for (int s = 0; s < RrbDepth; s++) begin
      if (rds[s].busy && rds[s].state == 0 && cyc - rds[s].acc > 3 * scfg.age_cap) begin
        for (int e = 0; e < ReadQueueDepth; e++) begin
          if (u_sched.u_sides.u_rd_queue.valid_q[e] && u_sched.u_sides.u_rd_queue.slot_q[e] == RrbIdxWidth'(s)) begin
            dram_addr_t a;
            int b;
            a = u_sched.u_sides.u_rd_queue.addr_q[e];
            b = {a.rank, a.bg, a.bank};
            $display("STUCK cyc %0d slot %0d entry %0d wait %0d r%0d g%0d b%0d row %0d issued %0d blk %0d/%0d/%0d hit %0d age %0d mode %0d open %0d row %0d colrdy %0d rowrdy %0d act_ok %0d pre_ok %0d col_ok %0d rankcmd %0d lvl %0d",
                     cyc, s, e, cyc - rds[s].acc, a.rank, a.bg, a.bank, a.row,
                     u_sched.u_sides.u_rd_queue.issued_q[e], u_sched.u_sides.u_rd_queue.blk_valid_q[e],
                     u_sched.u_sides.u_rd_queue.blk_issued_q[e], u_sched.u_sides.u_rd_queue.blk_idx_q[e],
                     u_sched.u_sides.u_rd_queue.hit_q[e], u_sched.u_sides.u_rd_queue.age_q[e], u_sched.write_mode_q,
                     u_sched.u_bank.open_q[b], u_sched.u_bank.row_q[b], u_sched.u_sides.u_rd_queue.col_ready_o[e],
                     u_sched.u_sides.u_rd_queue.row_ready_o[e], u_sched.u_bank.act_ok_o[b], u_sched.u_bank.pre_ok_o[b],
                     u_sched.u_bank.col_ok_rd_o[b], u_sched.u_ctrl.u_rank.rank_cmd_o[a.rank].op,
                     u_sched.u_ctrl.u_rank.rank_level_o[a.rank]);
          end
        end
      end
    end
  endtask

  logic pick_stop_q2;
  logic mdb_rd_check_q;
  int   mdb_rd_check_slot_q;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  task automatic random_timing(input bit nominal);
    int scale;
    scale = nominal ? 100 : rnd(75, 100);
    tim.rcd      = 8'(((6 * scale) + 99) / 100 + (nominal ? 0 : rnd(0, 1)));
    tim.rp       = 8'(((7 * scale) + 99) / 100 + (nominal ? 0 : rnd(0, 1)));
    tim.ras      = 8'(((13 * scale) + 99) / 100 + (nominal ? 0 : rnd(0, 2)));
    tim.rc       = tim.ras + tim.rp;
    tim.rrd_s    = 8'(nominal ? 1 : rnd(1, 2));
    tim.rrd_l    = 8'(nominal ? 2 : rnd(2, 3));
    tim.faw      = 8'(nominal ? 4 : rnd(3, 6));
    tim.ccd_s    = 8'(1);
    tim.ccd_l    = 8'(nominal ? 2 : rnd(2, 3));
    tim.ccd_l_wr = 8'(nominal ? 8 : rnd(6, 8));
    tim.wtr_s    = 8'(nominal ? 9 : rnd(6, 9));
    tim.wtr_l    = 8'(nominal ? 12 : rnd(9, 12));
    tim.rtw      = 8'(nominal ? 2 : rnd(2, 4));
    tim.rtr      = 8'(nominal ? 2 : rnd(1, 3));
    tim.wr       = 8'(((20 * scale) + 99) / 100 + (nominal ? 0 : rnd(0, 2)));
    tim.rtp      = 8'(nominal ? 4 : rnd(3, 4));
    tim.ppd      = 8'(nominal ? 1 : rnd(1, 2));
    tim.refsbrd  = 8'(nominal ? 12 : rnd(9, 12));
    tim.xp       = 8'(nominal ? 3 : rnd(2, 3));
    tim.cpded    = 8'(nominal ? 1 : rnd(1, 2));
    tim.mrd      = 8'd7;
    tim.mrw      = 8'd2;
    tim.mrr      = 8'd2;
    tim.rfc1     = 10'(nominal ? 118 : rnd(90, 200));
    tim.rfcsb    = 10'(nominal ? 52 : rnd(40, 100));
    tim.rfm      = tim.rfc1;
    tim.rfmsb    = tim.rfcsb;
    tim.xs       = 10'(nominal ? 122 : int'(tim.rfc1) + 4);
    tim.refi     = 16'(nominal ? 1560 : rnd(600, 1560));
  endtask

  task automatic set_population(input int ranks, input int bg_log2, input int bank_log2);
    pop.two_dimms = ranks == 4 || (ranks == 2 && ($urandom % 2) == 0);
    pop.two_ranks = ranks == 4 || (ranks == 2 && !pop.two_dimms);
    pop.bg_log2   = 2'(bg_log2);
    pop.bank_log2 = 2'(bank_log2);
    pop.row_bits  = 5'd16;
    num_ranks     = ranks;
    num_bgs       = 1 << bg_log2;
    num_banks     = 1 << bank_log2;
  endtask

  initial begin
    int     ranks;
    int     seed_value;
    longint drain_start;
    real    util;
    real    act_rate;
    real    bound;
    int     age_cap;
    logic [15:0] old_refi;

    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("ranks=%d", ranks)) ranks = 0;
    if (!$value$plusargs("retry=%d", retry_rate)) retry_rate = 0;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    park = $test$plusargs("park");
    debug = $test$plusargs("debug");
    debug_writes = $test$plusargs("debug_writes");
    retry_write = $test$plusargs("retry_write");
    collide = $test$plusargs("collide");
    collide_drain = $test$plusargs("collide_drain");
    collide_due = 1'b0;
    collide_line = 0;
    collide_writes = 0;
    drain_collisions = 0;
    met_left_behind = 0;
    write_mode_seen_q = 1'b0;
    enq_read_line_q = -1;
    rd_line_now = -1;
    enq_read_slot_q = -1;
    rd_slot_now = -1;
    collisions = 0;
    if (!$value$plusargs("late_enable=%d", late_enable)) late_enable = 0;
    void'($urandom(seed_value));

    cyc = 0;
    account_on = 1'b0;
    errors = 0;
    violations = 0;
    next_uid = 0;
    worst_wait = 0;
    pde_count = 0;
    pullin_count = 0;
    col_count = 0;
    act_count = 0;
    seq_pos = 0;
    wr_pos = longint'(2048);
    next_rd_port = 0;
    mix = mode == "mix";
    aged = mode == "aged";
    onebg = mode == "onebg";
    urgent = mode == "urgent";
    urgent_beside = 0;
    urgent_prev1 = '0;
    urgent_prev2 = '0;
    if (!$value$plusargs("quiesce_every=%d", quiesce_every)) quiesce_every = 0;
    wrap = mode == "wrap";
    wrap_phase = 0;
    wrap_phase_reads = 0;
    wrap_arrival = -1;
    wrap_release = -1;
    wrap_allowed = -1;
    wrap_turn = -1;
    wrap_line = -1;
    wrap_late = 1'b0;
    fresh = mode == "fresh";
    fresh_hits = 0;
    behind = mode == "behind";
    behind_pairs = 0;
    behind_bank = 0;
    behind_due = 0;
    behind_second_due = 1'b0;
    behind_mnt_due = 1'b0;
    switch_ranks = mode == "switch";
    switch_walk_wait = 0;
    switch_host_wait = 0;
    switch_walk_cols = 0;
    switch_cols = 0;
    switch_holds = 0;
    turn = mode == "turn";
    turn_pairs = 0;
    if (!$value$plusargs("wrap_hold=%d", wrap_hold)) wrap_hold = 65636;
    aged_phase_reads = 0;
    aged_phases = 0;
    aged_short_phases = 0;
    trigger_batches = 0;
    want_trigger = $test$plusargs("want_trigger");
    act_pairs_at_rrd_l = 0;
    rd_pairs_at_ccd_l = 0;
    closes_near_rd = 0;
    hold = mix || $test$plusargs("hold");
    if (!$value$plusargs("return_delay=%d", return_delay)) return_delay = 24;
    if (!$value$plusargs("mix_ports=%d", mix_ports)) mix_ports = 1;
    if (!$value$plusargs("mix_quota=%d", mix_quota)) mix_quota = 32;
    if (!$value$plusargs("r_period=%d", r_period)) r_period = 2;
    if (!$value$plusargs("w_period=%d", w_period)) w_period = 2;
    generating = 1'b0;
    retry_phase = 0;
    retries = 0;
    quiesces = 0;
    quiesce_held = 0;
    pick_stop = 1'b0;
    pick_stop_q2 = 1'b0;
    wr_seen = 1'b0;
    mdb_rd_pending = 1'b0;
    mdb_rd_check = 1'b0;
    mdb_rd_check_q = 1'b0;
    mdb_rd_check_slot = 0;
    mdb_rd_check_slot_q = 0;
    quiesce_req = 1'b0;
    for (int i = 0; i < ReadQueueDepth; i++) rd_slot_of_entry[i] = -1;
    for (int i = 0; i < RrbDepth; i++) rds[i].busy = 1'b0;
    for (int i = 0; i < WdbDepth; i++) begin
      wrs[i].busy = 1'b0;
      wrs[i].freed_pending = 1'b0;
    end
    checker_reset();

    // Configuration per mode
    rcfg.same_bank     = 1'b1;
    rcfg.postpone_max  = 4'd4;
    rcfg.pullin_max    = 4'd2;
    rcfg.raa_imt       = 10'd0;
    rcfg.raa_mmt       = 10'd0;
    rcfg.raa_ref_dec   = 10'd0;
    rcfg.hot_threshold = 16'd512;
    rcfg.window_refs   = 13'd0;
    scfg.wr_hi_wm      = 7'd48;
    scfg.wr_lo_wm      = 7'd16;
    scfg.min_batch     = 6'd8;
    scfg.age_cap       = 12'd512;
    scfg.page_policy   = PAGE_ADAPTIVE;
    scfg.pd_idle       = 12'd0;
    scfg.sr_req        = '0;
    alert_window       = 24;
    ca_window          = 12;
    mnt_rate           = 0;
    hot_lines          = 0;
    rd_rate            = 100;
    wr_rate            = 0;

    if (mode == "seq") begin
      set_population((ranks == 0) ? 1 : ranks, 3, 2);
      random_timing(1'b1);
      scfg.page_policy = PAGE_OPEN;
      if ($test$plusargs("write")) begin
        rd_rate = 0;
        wr_rate = 100;
      end
    end else if (mix) begin
      set_population((ranks == 0) ? 1 : ranks, 3, 2);
      random_timing(1'b1);
      wr_rate = 100;
    end else if (mode == "closed") begin
      set_population((ranks == 0) ? 1 : ranks, 3, 2);
      random_timing(1'b1);
      scfg.page_policy = PAGE_CLOSED;
    end else if (aged) begin
      // Batches of 8 writes from a full write queue, against 16 reads owed to over-age reads
      set_population(1, 3, 2);
      random_timing(1'b1);
      scfg.page_policy = PAGE_OPEN;
      scfg.min_batch   = 6'd4;
      scfg.wr_hi_wm    = 7'd60;
      scfg.wr_lo_wm    = 7'd56;
      scfg.age_cap     = 12'd128;
      wr_rate          = 100;
      // Writes start a row range of their own, so no read ever waits on a write to its line
      wr_pos           = longint'(1) << 20;
    end else if (onebg) begin
      // ACTs and RDs back to back in bank group 3, and refresh closes right behind the RDs
      set_population(1, 3, 2);
      random_timing(1'b1);
      scfg.page_policy  = PAGE_OPEN;
      tim.refi          = 16'd300;
      rcfg.same_bank    = seed_value % 2;
      rcfg.postpone_max = 4'd1;
      rcfg.pullin_max   = 4'd0;
    end else if (fresh || turn) begin
      // Urgent refresh at the postponement limit behind fresh row hits, or behind picks that meet
      // a mode turn in one bank group
      set_population(1, 3, 2);
      random_timing(1'b1);
      scfg.page_policy  = PAGE_OPEN;
      old_refi          = tim.refi;
      tim.refi          = 16'd300;
      rcfg.same_bank    = seed_value % 2;
      rcfg.postpone_max = 4'd1;
      rcfg.pullin_max   = 4'd0;
      // The fresh mode keeps the normal refresh interval and offers reads in 70% of the cycles,
      // below what the column slot serves beside the refresh, so banks are idle when reads arrive
      if (fresh) begin
        tim.refi = old_refi;
        rd_rate  = 70;
      end
      if (turn) begin
        scfg.wr_hi_wm  = 7'd6;
        scfg.wr_lo_wm  = 7'd2;
        scfg.min_batch = 6'd2;
        rd_rate        = 40;
        wr_rate        = 40;
      end
    end else if (urgent) begin
      set_population(1, 3, 2);
      random_timing(1'b1);
      scfg.page_policy   = PAGE_CLOSED;
      tim.refi           = 16'd544;
      rcfg.postpone_max  = 4'd1;
      rcfg.pullin_max    = 4'd0;
      rcfg.hot_threshold = 16'd21;
      rd_rate            = 60;
      wr_rate            = 30;
    end else if (behind) begin
      set_population(1, 3, 2);
      random_timing(1'b1);
      scfg.page_policy = PAGE_OPEN;
    end else if (switch_ranks) begin
      // The walk steps and the host reads of rank 1 must get past the rank-0 stream
      set_population(2, 3, 2);
      random_timing(1'b1);
      scfg.page_policy = PAGE_OPEN;
      scfg.age_cap     = 12'd128;
      mnt_rate         = 3;
    end else if (wrap) begin
      // One rank, so the host reads wait out the same self-refresh as the write-back
      set_population(1, 3, 2);
      random_timing(1'b1);
      scfg.page_policy = PAGE_OPEN;
      scfg.age_cap     = 12'd2000;
      rd_rate          = 0;
    end else if (mode == "sparse") begin
      // Requests a few cycles apart, so they keep meeting ranks on their way into power-down
      set_population((ranks == 0) ? 2 : ranks, 2, 1);
      random_timing(1'b0);
      scfg.pd_idle      = 12'(rnd(1, 6));
      rcfg.same_bank    = $urandom % 2;
      rcfg.pullin_max   = 4'(rnd(1, 4));
      mnt_rate          = 2;
      rd_rate           = 8;
      wr_rate           = 4;
    end else begin
      int pick;
      pick = rnd(0, 2);
      set_population((ranks != 0) ? ranks : (pick == 0) ? 1 : (pick == 1) ? 2 : 4, rnd(1, 3), rnd(0, 2));
      random_timing(1'b0);
      scfg.page_policy   = page_policy_e'(rnd(0, 2));
      scfg.wr_hi_wm      = 7'(rnd(8, 48));
      scfg.wr_lo_wm      = 7'(rnd(0, int'(scfg.wr_hi_wm) - 4));
      scfg.min_batch     = 6'(rnd(1, 16));
      scfg.age_cap       = 12'(rnd(128, 1024));
      scfg.pd_idle       = ($urandom % 2) ? 12'(rnd(16, 200)) : '0;
      rcfg.same_bank     = $urandom % 2;
      rcfg.postpone_max  = 4'(rnd(1, 4));
      rcfg.pullin_max    = 4'(rnd(0, 4));
      rcfg.raa_imt       = ($urandom % 2) ? 10'(rnd(16, 48)) : '0;
      rcfg.raa_mmt       = rcfg.raa_imt * 3;
      rcfg.raa_ref_dec   = rcfg.raa_imt;
      rcfg.hot_threshold = ($urandom % 2) ? 16'(rnd(8, 48)) : 16'd0;
      alert_window       = rnd(8, 32);
      ca_window          = rnd(2, alert_window);
      mnt_rate           = rnd(0, 20);
      hot_lines          = 16;
      rd_rate            = rnd(20, 100);
      wr_rate            = rnd(20, 100);
      for (int i = 0; i < 16; i++) hot[i] = longint'(random_addr());
      if (collide) mnt_rate = 20;
    end
    void'($value$plusargs("mnt_rate=%d", mnt_rate));
    // A reduced write side gets watermarks that it can reach
    if (int'(scfg.wr_hi_wm) > WriteDepth - 2) begin
      scfg.wr_hi_wm = 7'(WriteDepth - 2);
      scfg.wr_lo_wm = (scfg.wr_hi_wm > 7'd4) ? scfg.wr_hi_wm - 7'd4 : '0;
    end
    if (late_enable > 0) begin
      scfg.pd_idle = 12'd16;
      if (num_ranks > 1) scfg.sr_req[num_ranks-1] = 1'b1;
    end

    // Request rates and the age cap of a run may be set by hand
    void'($value$plusargs("rd_rate=%d", rd_rate));
    void'($value$plusargs("wr_rate=%d", wr_rate));
    void'($value$plusargs("mnt_rate=%d", mnt_rate));
    if ($value$plusargs("age_cap=%d", age_cap)) scfg.age_cap = 12'(age_cap);

    $display("sched bench: mode %s ranks %0d bgs %0d banks %0d policy %s same_bank %0d alert_window %0d",
             mode, num_ranks, num_bgs, num_banks, scfg.page_policy.name(), rcfg.same_bank, alert_window);
    $display("timing: rcd %0d rp %0d ras %0d rc %0d rrd %0d/%0d faw %0d ccd %0d/%0d/%0d wtr %0d/%0d rtw %0d rtr %0d wr %0d rtp %0d refi %0d rfc %0d/%0d",
             tim.rcd, tim.rp, tim.ras, tim.rc, tim.rrd_s, tim.rrd_l, tim.faw, tim.ccd_s, tim.ccd_l, tim.ccd_l_wr,
             tim.wtr_s, tim.wtr_l, tim.rtw, tim.rtr, tim.wr, tim.rtp, tim.refi, tim.rfc1, tim.rfcsb);

    enable = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Configured but not enabled: nothing may reach the DIMMs
    while (cyc < late_enable) begin
      @(posedge clk);
      on_edge();
      @(negedge clk);
      drive_inputs();
    end
    if (late_enable > 0) scfg.sr_req = '0;
    enable = 1'b1;
    for (int r = 0; r < MaxRanks; r++) ref_base[r] = cyc;
    generating = 1'b1;

    // Traffic
    while (cyc < run_cycles) begin
      @(posedge clk);
      on_edge();
      @(negedge clk);
      if (park && num_ranks > 1) begin
        // Park rank 1 in self-refresh for a while
        scfg.sr_req[1] = (cyc % 8000) >= 5000 && (cyc % 8000) < 6500;
      end
      if (wrap) drive_wrap();
      // Quiesce once in mid-traffic: every bank closed and nothing unretired at the acknowledge
      if (mode == "random" && cyc == run_cycles / 2) quiesce_req = 1'b1;
      if (quiesce_every > 0 && cyc % quiesce_every == 0) quiesce_req = 1'b1;
      if (quiesce_req && quiesce_ack) begin
        if (quiesce_held == 0) begin
          quiesces++;
          if (col_pipe.size() != 0) fail("quiesce acknowledged with column commands unretired");
          if (row_pipe.size() != 0) begin
            fail($sformatf("quiesce acknowledged with %0d row commands unretired, the first %s due in cycle %0d",
                           row_pipe.size(), row_pipe[0].op.name(), row_due[0]));
          end
          if (retry_phase != 0) fail("quiesce acknowledged during a retry");
          for (int r = 0; r < MaxRanks; r++) begin
            for (int g = 0; g < MaxBankGroups; g++) begin
              for (int k = 0; k < MaxBanks; k++) begin
                if (open_b[r][g][k]) fail("quiesce acknowledged with a bank open");
              end
            end
          end
        end
        quiesce_held++;
        if (quiesce_held == 50) begin
          quiesce_req  = 1'b0;
          quiesce_held = 0;
        end
      end
      if (cyc == run_cycles / 4) begin
        window_start = cyc;
        col_count = 0;
        act_count = 0;
        account_clear();
        account_on = mode == "closed";
      end
      drive_inputs();
    end

    account_on = 1'b0;
    util     = real'(col_count) / real'(cyc - window_start);
    act_rate = real'(act_count) / real'(cyc - window_start);

    // Drain
    generating   = 1'b0;
    scfg.sr_req  = '0;
    drain_start  = cyc;
    while ((reads_done < reads_sent || writes_done < writes_sent || steps_done < steps_sent
            || retry_phase != 0) && cyc < drain_start + 20000) begin
      @(posedge clk);
      on_edge();
      @(negedge clk);
      drive_inputs();
    end
    repeat (3 * alert_window) begin
      @(posedge clk);
      on_edge();
      @(negedge clk);
      drive_inputs();
    end

    if (reads_done != reads_sent) fail($sformatf("%0d of %0d reads retired", reads_done, reads_sent));
    if (writes_done != writes_sent) fail($sformatf("%0d of %0d writes retired", writes_done, writes_sent));
    if (steps_done != steps_sent) fail($sformatf("%0d of %0d maintenance steps done", steps_done, steps_sent));
    if (!idle) fail("scheduler not idle after the drain");

    bound = 4.0 * num_ranks / real'(tim.faw);
    if (bound > 1.0) bound = 1.0;
    if (mode == "random" && quiesces == 0) fail("quiesce never acknowledged");
    if (quiesce_every > 0 && quiesces < run_cycles / quiesce_every / 2) begin
      fail($sformatf("%0d quiesces acknowledged, fewer than half of those asked for", quiesces));
    end
    $display("RESULT mode=%s reads=%0d writes=%0d steps=%0d retries=%0d quiesces=%0d violations=%0d errors=%0d",
             mode, reads_sent, writes_sent, steps_sent, retries, quiesces, violations, errors);
    $display("RESULT worst_wait=%0d age_cap=%0d (%s)", worst_wait, scfg.age_cap, worst_what);
    $display("RESULT raa_peak=%0d raa_mmt=%0d row_peak=%0d hot_threshold=%0d", raa_peak, rcfg.raa_mmt, row_peak,
             rcfg.hot_threshold);
    if (mode == "seq" || mix) begin
      $display("RESULT data_bus_utilization=%0.3f", util);
    end
    $display("RESULT pde=%0d pulled_in_refs=%0d", pde_count, pullin_count);
    if (collide) begin
      $display("RESULT reads_of_waiting_lines=%0d writes_to_waiting_lines=%0d drains_met_by_read=%0d",
               collisions, collide_writes, drain_collisions);
      if (drain_collisions == 0) fail("no read met a write-back in the cycle of its drain");
      if (collide_writes == 0 && wr_rate > 0) fail("no host write went to a waiting line");
      // Without host writes a batch often holds a single write-back, and it ends one cycle after
      // that write-back takes its write entry, before its WR
      $display("RESULT met_writebacks_left_behind=%0d", met_left_behind);
      if (wr_rate == 0 && met_left_behind == 0) fail("no batch left behind a write-back that a read met");
    end
    if (mode == "closed") begin
      $display("RESULT act_rate=%0.3f bound=%0.3f ratio=%0.3f", act_rate, bound, act_rate / bound);
      account_report();
    end
    $display("RESULT write_batches_by_trigger=%0d trigger=%0d step_depth=%0d", trigger_batches,
             u_sched.u_mode.WbTrigger, StepDepth);
    if (want_trigger && trigger_batches == 0) fail("no write batch was started by the write-back trigger");
    if (aged) begin
      $display("RESULT read_phases=%0d short_with_over_age_reads=%0d", aged_phases, aged_short_phases);
      if (aged_phases == 0) fail("no read phase ended");
      if (aged_short_phases != 0) fail("read phases shorter than four minimum batches while reads were over age");
    end
    if (onebg) begin
      $display("RESULT act_pairs_at_rrd_l=%0d rd_pairs_at_ccd_l=%0d refresh_closes_near_rd=%0d",
               act_pairs_at_rrd_l, rd_pairs_at_ccd_l, closes_near_rd);
      if (act_pairs_at_rrd_l == 0 || rd_pairs_at_ccd_l == 0 || closes_near_rd == 0) begin
        fail("the run did not reach ACT pairs at RRD_L, RD pairs at CCD_L and refresh closes behind a RD");
      end
    end
    if (urgent) begin
      $display("RESULT urgent_ref_beside_urgent_rfm_cycles=%0d", urgent_beside);
      if (urgent_beside == 0) fail("no urgent REF met an urgent RFM of another bank index");
    end
    if (fresh) begin
      $display("RESULT fresh_row_hits=%0d reads=%0d refreshes=%0d", fresh_hits, reads_sent, ref_count[0]);
      if (fresh_hits < reads_sent / 2) fail("fewer than half of the reads went as fresh row hits");
    end
    if (behind) begin
      $display("RESULT behind_pairs=%0d fresh_row_hits=%0d", behind_pairs, fresh_hits);
      if (behind_pairs < 100) fail("fewer than 100 reads one cycle behind a miss to their bank");
    end
    if (switch_ranks) begin
      $display("RESULT switch: walk RD wait %0d, rank-1 host read wait %0d, age_cap %0d, walk share %0.3f of %0d column commands, %0d cycles held for a rank switch",
               switch_walk_wait, switch_host_wait, scfg.age_cap, real'(switch_walk_cols) / real'(switch_cols),
               switch_cols, switch_holds);
      if (switch_holds == 0) fail("the column slot never waited for a rank switch");
      if (switch_walk_wait > SwitchWaitMax) fail("a walk read waited behind the rank-0 stream");
      if (switch_host_wait > int'(scfg.age_cap) + SwitchWaitMax) fail("an over-age read waited behind the rank-0 stream");
    end
    if (turn) begin
      $display("RESULT turn_pairs=%0d refresh_closes_near_rd=%0d", turn_pairs, closes_near_rd);
      if (turn_pairs == 0 || closes_near_rd == 0) fail("the run did not reach picks at a mode turn and refresh closes behind a RD");
    end
    if (wrap) begin
      $display("RESULT wrap: write-back held %0d cycles, age %0d (%0d modulo 65536) when read mode may end after %0d RDs, age_cap %0d",
               wrap_release - wrap_arrival, wrap_allowed - wrap_arrival, (wrap_allowed - wrap_arrival) % 65536,
               wrap_phase_reads, scfg.age_cap);
      if (wrap_turn >= 0) $display("RESULT wrap: write mode %0d cycles after read mode may end", wrap_turn - wrap_allowed);
      if (wrap_phase < 3) fail("read mode never reached its minimum batches after the self-refresh");
      else if (wrap_phase < 4) fail("no write mode by the end of the run");
    end
    if (errors == 0 && violations == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  task automatic drive_idle();
    rd_req_valid      = 1'b0;
    rd_req            = '0;
    wr_req_valid      = 1'b0;
    wr_req            = '0;
    mnt_req_valid     = 1'b0;
    mnt_req           = '0;
    mdb_wr_valid      = 1'b0;
    mdb_wr_slot       = '0;
    mdb_wr_data       = '0;
    mdb_wr_ue         = 1'b0;
    mdb_rd_en         = 1'b0;
    mdb_rd_slot       = '0;
    rd_retire_valid   = 1'b0;
    rd_retire         = '0;
    wr_retire_valid   = 1'b0;
    wr_retire         = '0;
    col_requeue_valid = 1'b0;
    col_requeue       = '0;
    pick_stop         = 1'b0;
    banks_closed      = 1'b0;
    row_retire        = '0;
    row_requeue       = '0;
  endtask

endmodule
