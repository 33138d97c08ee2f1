// Bank, bank-group and rank state of one group: open rows and the timing counters.
// Every counter holds the cycles left before its command may be picked and is loaded from
// the registered picks, so a pick made in cycle p lands in the counters at the end of p+1.
// Stage 1 takes each bank's readiness for two cycles ahead, when level 2 of the pick uses it,
// and the enqueue-stage shortcuts take it for the next cycle. The pick covers the picks that
// the counters have not seen yet.
`include "sf_assert.svh"

module sf_sched_bank
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    // Ranks held, from rank 0 up. The ports keep every rank, and those not held read as closed
    // and never ready.
    parameter int unsigned Ranks = MaxRanks
) (
    input logic clk_i,
    input logic rst_ni,

    // Mode-register spacings and REFI are not used here, nor the entry index of a pick
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_cfg_t timing_cfg_i,

    // Registered picks and recovery
    input col_pick_t col_pick_i,
    input row_pick_t row_pick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      banks_closed_i,

    // Blocks from the rank controller and the refresh unit
    input logic [MaxRanks-1:0]                                  rank_active_i,
    input logic [MaxRanks-1:0]                                  blk_act_rank_i,
    input logic [MaxRanks-1:0][     MaxBanks-1:0]               blk_act_sb_i,
    input logic [MaxRanks-1:0]                                  blk_cas_rank_i,
    input logic [MaxRanks-1:0][     MaxBanks-1:0]               blk_cas_sb_i,
    input logic [MaxRanks-1:0][MaxBankGroups-1:0][MaxBanks-1:0] act_block_i,

    // Row state
    output logic [NumFlatBanks-1:0]               bank_open_o,
    output logic [NumFlatBanks-1:0]               bank_open_d_o,
    output logic [NumFlatBanks-1:0][RowWidth-1:0] bank_row_d_o,
    output logic [NumFlatBanks-1:0]               close_o,

    // Readiness two cycles ahead for stage 1, and for the next cycle
    output logic [NumFlatBanks-1:0] col_ok_rd_o,
    output logic [NumFlatBanks-1:0] col_ok_wr_o,
    output logic [NumFlatBanks-1:0] act_ok_o,
    output logic [NumFlatBanks-1:0] pre_ok_o,
    output logic [NumFlatBanks-1:0] col_ok_rd_next_o,
    output logic [NumFlatBanks-1:0] act_ok_next_o,

    // Forced-close blocks per bank, for level 2 of the pick
    output logic [NumFlatBanks-1:0] act_forced_o,
    output logic [NumFlatBanks-1:0] col_forced_o,

    // Rank summaries for the rank controller
    output logic [MaxRanks-1:0]               all_closed_o,
    output logic [MaxRanks-1:0]               all_act_ok_o,
    output logic [MaxRanks-1:0]               preab_ok_o,
    output logic [MaxRanks-1:0][MaxBanks-1:0] sb_closed_o,
    output logic [MaxRanks-1:0][MaxBanks-1:0] sb_act_ok_o,
    output logic [MaxRanks-1:0][MaxBanks-1:0] sb_pre_ok_o,
    output logic [MaxRanks-1:0]               any_ok_o,
    output logic [MaxRanks-1:0]               ref_ok_o,
    output logic [MaxRanks-1:0]               exit_ok_o,
    output logic [MaxRanks-1:0][         2:0] faw_room_o,
    output logic [MaxRanks-1:0][         2:0] faw_room_ahead_o,

    // Recovery PREab of a retry
    output logic [MaxRanks-1:0] close_ok_o
);

  localparam int unsigned FawSlots = 4;
  localparam int unsigned HeldBanks = Ranks * (NumFlatBanks / MaxRanks);
  localparam int unsigned HeldRankBgs = Ranks * (NumRankBgs / MaxRanks);

  // Spacings widened to the counter width
  cnt_t t_rcd;
  cnt_t t_rp;
  cnt_t t_ras;
  cnt_t t_rc;
  cnt_t t_rrd_s;
  cnt_t t_rrd_l;
  cnt_t t_faw;
  cnt_t t_ccd_s;
  cnt_t t_ccd_l;
  cnt_t t_ccd_l_wr;
  cnt_t t_wtr_s;
  cnt_t t_wtr_l;
  cnt_t t_rtw;
  cnt_t t_rtr;
  cnt_t t_wr;
  cnt_t t_rtp;
  cnt_t t_ppd;
  cnt_t t_refsbrd;
  cnt_t t_xp;
  cnt_t t_cpded;
  cnt_t t_rfc1;
  cnt_t t_rfcsb;
  cnt_t t_rfm;
  cnt_t t_rfmsb;
  cnt_t t_xs;
  cnt_t t_rtw_rtr;

  assign t_rcd      = cnt_t'(timing_cfg_i.rcd);
  assign t_rp       = cnt_t'(timing_cfg_i.rp);
  assign t_ras      = cnt_t'(timing_cfg_i.ras);
  assign t_rc       = cnt_t'(timing_cfg_i.rc);
  assign t_rrd_s    = cnt_t'(timing_cfg_i.rrd_s);
  assign t_rrd_l    = cnt_t'(timing_cfg_i.rrd_l);
  assign t_faw      = cnt_t'(timing_cfg_i.faw);
  assign t_ccd_s    = cnt_t'(timing_cfg_i.ccd_s);
  assign t_ccd_l    = cnt_t'(timing_cfg_i.ccd_l);
  assign t_ccd_l_wr = cnt_t'(timing_cfg_i.ccd_l_wr);
  assign t_wtr_s    = cnt_t'(timing_cfg_i.wtr_s);
  assign t_wtr_l    = cnt_t'(timing_cfg_i.wtr_l);
  assign t_rtw      = cnt_t'(timing_cfg_i.rtw);
  assign t_rtr      = cnt_t'(timing_cfg_i.rtr);
  assign t_wr       = cnt_t'(timing_cfg_i.wr);
  assign t_rtp      = cnt_t'(timing_cfg_i.rtp);
  assign t_ppd      = cnt_t'(timing_cfg_i.ppd);
  assign t_refsbrd  = cnt_t'(timing_cfg_i.refsbrd);
  assign t_xp       = cnt_t'(timing_cfg_i.xp);
  assign t_cpded    = cnt_t'(timing_cfg_i.cpded);
  assign t_rfc1     = cnt_t'(timing_cfg_i.rfc1);
  assign t_rfcsb    = cnt_t'(timing_cfg_i.rfcsb);
  assign t_rfm      = cnt_t'(timing_cfg_i.rfm);
  assign t_rfmsb    = cnt_t'(timing_cfg_i.rfmsb);
  assign t_xs       = cnt_t'(timing_cfg_i.xs);
  assign t_rtw_rtr  = (t_rtw > t_rtr) ? t_rtw : t_rtr;

  // Per bank
  logic     [    HeldBanks-1:0]               open_q;
  logic     [    HeldBanks-1:0][RowWidth-1:0] row_q;
  logic     [    HeldBanks-1:0]               ap_pending_q;
  logic     [    HeldBanks-1:0]               unused_row_q;
  cnt_t     [    HeldBanks-1:0]               act_cnt_q;
  cnt_t     [    HeldBanks-1:0]               cas_cnt_q;
  cnt_t     [    HeldBanks-1:0]               pre_cnt_q;

  // Per rank and bank group
  cnt_t     [  HeldRankBgs-1:0]               act_bg_q;
  cnt_t     [  HeldRankBgs-1:0]               cas_rd_bg_q;
  cnt_t     [  HeldRankBgs-1:0]               cas_wr_bg_q;

  // Per rank
  cnt_t     [        Ranks-1:0]               act_rank_q;
  cnt_t     [        Ranks-1:0]               any_rank_q;
  cnt_t     [        Ranks-1:0]               ref_rank_q;
  cnt_t     [        Ranks-1:0]               pre_rank_q;
  cnt_t     [        Ranks-1:0]               exit_rank_q;
  cnt_t     [        Ranks-1:0]               cas_rd_rank_q;
  cnt_t     [        Ranks-1:0]               cas_wr_rank_q;
  cnt_t     [        Ranks-1:0][FawSlots-1:0] faw_q;

  // Decoded picks
  phy_row_t                                   row;
  logic                                       row_valid;
  logic                                       col_valid;
  logic                                       col_write;
  logic     [FlatBankWidth-1:0]               col_bank;
  logic     [  RankBgWidth-1:0]               col_rank_bg;

  assign row         = row_pick_i.cmd;
  assign row_valid   = row_pick_i.valid && row.op != ROW_NOP;
  assign col_valid   = col_pick_i.valid;
  assign col_write   = col_pick_i.write;
  assign col_bank    = flat_bank(col_pick_i.addr);
  assign col_rank_bg = {col_pick_i.addr.rank, col_pick_i.addr.bg};

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [HeldBanks-1:0] act_here;
  logic [HeldBanks-1:0] pre_here;
  logic [HeldBanks-1:0] refsb_here;
  logic [HeldBanks-1:0] rfmsb_here;
  logic [HeldBanks-1:0] col_here;
  logic [HeldBanks-1:0] ap_here;
  logic [HeldBanks-1:0] implicit_pre;
  logic [HeldBanks-1:0] recovery_close;
  logic [HeldBanks-1:0] close;

  for (genvar b = 0; b < HeldBanks; b++) begin : g_bank_ev
    localparam logic [RankWidth-1:0] R = RankWidth'(b >> (BgWidth + BankWidth));
    localparam logic [BgWidth-1:0] G = BgWidth'(b >> BankWidth);
    localparam logic [BankWidth-1:0] K = BankWidth'(b);
    logic rank_match;
    logic index_match;
    assign rank_match = row_valid && row.rank == R;
    assign index_match = rank_match && row.bank == K;
    assign act_here[b] = index_match && row.bg == G && row.op == ROW_ACT;
    assign pre_here[b]   = (index_match && row.bg == G && row.op == ROW_PRE)
                         || (index_match && row.op == ROW_PRESB)
                         || (rank_match && row.op == ROW_PREAB);
    assign refsb_here[b] = index_match && row.op == ROW_REFSB;
    assign rfmsb_here[b] = index_match && row.op == ROW_RFMSB;
    assign col_here[b] = col_valid && int'(col_bank) == b;
    assign ap_here[b] = col_here[b] && col_pick_i.ap;
    assign implicit_pre[b] = ap_pending_q[b] && pre_cnt_q[b] == '0;

    // Recovery PREab skips ranks in power-down or self-refresh
    assign recovery_close[b] = banks_closed_i && rank_active_i[R];
  end

  // Row state including this cycle's picks, for the hit bit of new entries
  always_comb begin
    bank_open_d_o = '0;
    bank_row_d_o  = '0;
    for (int unsigned b = 0; b < HeldBanks; b++) begin
      bank_open_d_o[b] = open_q[b];
      bank_row_d_o[b]  = row_q[b];
      if (act_here[b]) begin
        bank_open_d_o[b] = 1'b1;
        bank_row_d_o[b]  = row.row;
      end
      if (pre_here[b] || ap_here[b] || recovery_close[b]) begin
        bank_open_d_o[b] = 1'b0;
      end
    end
  end

  assign close = pre_here | ap_here | recovery_close;

  cnt_t [HeldBanks-1:0] act_cnt_d;
  cnt_t [HeldBanks-1:0] cas_cnt_d;
  cnt_t [HeldBanks-1:0] pre_cnt_d;
  logic [HeldBanks-1:0] ap_pending_d;
  logic [HeldBanks-1:0] unused_row_d;

  always_comb begin
    for (int unsigned b = 0; b < HeldBanks; b++) begin
      cnt_t act_k;
      cnt_t cas_k;
      cnt_t pre_k;
      act_k = '0;
      cas_k = '0;
      pre_k = '0;
      if (act_here[b]) begin
        act_k = t_rc;
        cas_k = t_rcd;
        pre_k = t_ras;
      end
      if (pre_here[b]) begin
        act_k = t_rp;
      end
      if (refsb_here[b]) begin
        act_k = t_rfcsb;
      end
      if (rfmsb_here[b]) begin
        act_k = t_rfmsb;
      end
      if (col_here[b]) begin
        pre_k = col_write ? t_wr : t_rtp;
      end

      // Auto-precharge and recovery close count as a PRE picked now, one cycle later in the pipe
      if (implicit_pre[b] || recovery_close[b]) begin
        act_k = (act_k > t_rp + 1'b1) ? act_k : t_rp + 1'b1;
      end

      act_cnt_d[b]    = cnt_next(act_cnt_q[b], act_k);
      cas_cnt_d[b]    = cnt_next(cas_cnt_q[b], cas_k);
      pre_cnt_d[b]    = cnt_next(pre_cnt_q[b], pre_k);
      ap_pending_d[b] = ap_here[b] || (ap_pending_q[b] && !implicit_pre[b]);
      unused_row_d[b] = act_here[b] || (unused_row_q[b] && !col_here[b] && !close[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      row_q        <= '0;
      ap_pending_q <= '0;
      unused_row_q <= '0;
      act_cnt_q    <= '0;
      cas_cnt_q    <= '0;
      pre_cnt_q    <= '0;
    end else begin
      open_q       <= bank_open_d_o[HeldBanks-1:0];
      row_q        <= bank_row_d_o[HeldBanks-1:0];
      ap_pending_q <= ap_pending_d;
      unused_row_q <= unused_row_d;
      act_cnt_q    <= act_cnt_d;
      cas_cnt_q    <= cas_cnt_d;
      pre_cnt_q    <= pre_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank groups and ranks
  // ---------------------------------------------------------------------------

  cnt_t [HeldRankBgs-1:0]               act_bg_d;
  cnt_t [HeldRankBgs-1:0]               cas_rd_bg_d;
  cnt_t [HeldRankBgs-1:0]               cas_wr_bg_d;
  cnt_t [      Ranks-1:0]               act_rank_d;
  cnt_t [      Ranks-1:0]               any_rank_d;
  cnt_t [      Ranks-1:0]               ref_rank_d;
  cnt_t [      Ranks-1:0]               pre_rank_d;
  cnt_t [      Ranks-1:0]               exit_rank_d;
  cnt_t [      Ranks-1:0]               cas_rd_rank_d;
  cnt_t [      Ranks-1:0]               cas_wr_rank_d;
  cnt_t [      Ranks-1:0][FawSlots-1:0] faw_d;

  always_comb begin
    for (int unsigned rg = 0; rg < HeldRankBgs; rg++) begin
      logic row_here;
      logic cas_here;
      row_here = row_valid && row.op == ROW_ACT && {row.rank, row.bg} == RankBgWidth'(rg);
      cas_here = col_valid && col_rank_bg == RankBgWidth'(rg);
      act_bg_d[rg]    = cnt_next(act_bg_q[rg], row_here ? t_rrd_l : '0);
      cas_rd_bg_d[rg] = cnt_next(cas_rd_bg_q[rg], !cas_here ? '0 : col_write ? t_wtr_l : t_ccd_l);
      cas_wr_bg_d[rg] = cnt_next(cas_wr_bg_q[rg], !cas_here ? '0 : col_write ? t_ccd_l_wr : t_rtw);
    end

    for (int unsigned r = 0; r < Ranks; r++) begin
      logic here;
      logic cas_same;
      logic cas_other;
      cnt_t act_k;
      cnt_t any_k;
      cnt_t ref_k;
      cnt_t pre_k;
      cnt_t exit_k;
      cnt_t rd_k;
      cnt_t wr_k;
      logic faw_loaded;

      here      = row_valid && row.rank == RankWidth'(r);
      cas_same  = col_valid && col_pick_i.addr.rank == RankWidth'(r);
      cas_other = col_valid && col_pick_i.addr.rank != RankWidth'(r);
      act_k     = '0;
      any_k     = '0;
      ref_k     = '0;
      pre_k     = '0;
      exit_k    = '0;
      if (here) begin
        if (row.op == ROW_ACT) begin
          act_k = t_rrd_s;
        end
        if (row.op inside {ROW_PRE, ROW_PRESB, ROW_PREAB}) begin
          pre_k = t_ppd;
        end
        if (row.op inside {ROW_REFSB, ROW_RFMSB}) begin
          act_k = t_refsbrd;
          ref_k = t_refsbrd;
        end
        if (row.op inside {ROW_PDE, ROW_SRE}) begin
          exit_k = t_cpded;
        end
        if (row.op == ROW_REFAB) begin
          any_k = t_rfc1;
        end
        if (row.op == ROW_RFMAB) begin
          any_k = t_rfm;
        end
        if (row.op == ROW_PDX) begin
          any_k = t_xp;
        end
        if (row.op == ROW_SRX) begin
          any_k = t_xs;
        end
      end
      rd_k = '0;
      wr_k = '0;
      if (cas_same) begin
        rd_k = col_write ? t_wtr_s : t_ccd_s;
        wr_k = col_write ? t_ccd_s : t_rtw;
      end else if (cas_other) begin
        rd_k = t_rtr;
        wr_k = col_write ? t_rtr : t_rtw_rtr;
      end

      act_rank_d[r]    = cnt_next(act_rank_q[r], act_k);
      any_rank_d[r]    = cnt_next(any_rank_q[r], any_k);
      ref_rank_d[r]    = cnt_next(ref_rank_q[r], ref_k);
      pre_rank_d[r]    = cnt_next(pre_rank_q[r], pre_k);
      exit_rank_d[r]   = cnt_next(exit_rank_q[r], exit_k);
      cas_rd_rank_d[r] = cnt_next(cas_rd_rank_q[r], rd_k);
      cas_wr_rank_d[r] = cnt_next(cas_wr_rank_q[r], wr_k);

      // Four-activate window: the ACT takes the lowest expired slot
      faw_loaded = 1'b0;
      for (int unsigned s = 0; s < FawSlots; s++) begin
        if (here && row.op == ROW_ACT && !faw_loaded && faw_q[r][s] == '0) begin
          faw_d[r][s] = cnt_next('0, t_faw);
          faw_loaded  = 1'b1;
        end else begin
          faw_d[r][s] = cnt_dec(faw_q[r][s]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_bg_q      <= '0;
      cas_rd_bg_q   <= '0;
      cas_wr_bg_q   <= '0;
      act_rank_q    <= '0;
      any_rank_q    <= '0;
      ref_rank_q    <= '0;
      pre_rank_q    <= '0;
      exit_rank_q   <= '0;
      cas_rd_rank_q <= '0;
      cas_wr_rank_q <= '0;
      faw_q         <= '0;
    end else begin
      act_bg_q      <= act_bg_d;
      cas_rd_bg_q   <= cas_rd_bg_d;
      cas_wr_bg_q   <= cas_wr_bg_d;
      act_rank_q    <= act_rank_d;
      any_rank_q    <= any_rank_d;
      ref_rank_q    <= ref_rank_d;
      pre_rank_q    <= pre_rank_d;
      exit_rank_q   <= exit_rank_d;
      cas_rd_rank_q <= cas_rd_rank_d;
      cas_wr_rank_q <= cas_wr_rank_d;
      faw_q         <= faw_d;
    end
  end

  logic [MaxRanks-1:0][2:0] faw_room;
  logic [MaxRanks-1:0][2:0] faw_room_ahead;

  always_comb begin
    faw_room       = '0;
    faw_room_ahead = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      logic [2:0] room;
      logic [2:0] room_ahead;
      room       = '0;
      room_ahead = '0;
      for (int unsigned s = 0; s < FawSlots; s++) begin
        room       = room + 3'(faw_q[r][s] <= cnt_t'(1));
        room_ahead = room_ahead + 3'(faw_q[r][s] <= cnt_t'(2));
      end
      faw_room[r]       = room;
      faw_room_ahead[r] = room_ahead;
    end
  end

  assign faw_room_o       = faw_room;
  assign faw_room_ahead_o = faw_room_ahead;

  // ---------------------------------------------------------------------------
  // Readiness
  // ---------------------------------------------------------------------------

  // A counter at most `ahead` allows its command `ahead` cycles on
  for (genvar b = 0; b < HeldBanks; b++) begin : g_ready
    localparam int unsigned R = unsigned'(b) >> (BgWidth + BankWidth);
    localparam int unsigned RG = unsigned'(b) >> BankWidth;
    localparam int unsigned G = (unsigned'(b) >> BankWidth) % MaxBankGroups;
    localparam int unsigned K = unsigned'(b) % MaxBanks;
    logic [1:0] rank_ok;
    logic       cas_free;
    logic       act_free;
    logic [1:0] col_rd;
    logic [1:0] act;

    // Write and PRE readiness are needed two cycles ahead only
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] col_wr;
    logic [1:0] pre;
    /* verilator lint_on UNUSEDSIGNAL */

    // A row that has not had its first column command yet gets it past a forced close. At
    // raa_mmt 1 or hot_threshold 1 the ACT itself makes the RFM urgent, and closing the row
    // unused would send the same ACT and RFM again forever.
    assign cas_free = (!blk_cas_rank_i[R] && !blk_cas_sb_i[R][K]) || unused_row_q[b];
    assign act_free = !blk_act_rank_i[R] && !blk_act_sb_i[R][K];

    for (genvar a = 0; a < 2; a++) begin : g_ahead
      localparam cnt_t Ahead = cnt_t'(a + 1);
      assign rank_ok[a] = rank_active_i[R] && any_rank_q[R] <= Ahead;
      assign col_rd[a] = rank_ok[a] && cas_free && cas_cnt_q[b] <= Ahead
                      && cas_rd_bg_q[RG] <= Ahead && cas_rd_rank_q[R] <= Ahead;
      assign col_wr[a] = rank_ok[a] && cas_free && cas_cnt_q[b] <= Ahead
                      && cas_wr_bg_q[RG] <= Ahead && cas_wr_rank_q[R] <= Ahead;
      assign act[a] = rank_ok[a] && act_free && !act_block_i[R][G][K] && !ap_pending_q[b]
                   && act_cnt_q[b] <= Ahead && act_bg_q[RG] <= Ahead && act_rank_q[R] <= Ahead
                   && (a == 0 ? faw_room[R] : faw_room_ahead[R]) != '0;
      assign pre[a] = rank_ok[a] && pre_cnt_q[b] <= Ahead && pre_rank_q[R] <= Ahead;
    end

    assign col_ok_rd_o[b]      = col_rd[1];
    assign col_ok_wr_o[b]      = col_wr[1];
    assign act_ok_o[b]         = act[1];
    assign pre_ok_o[b]         = pre[1];
    assign col_ok_rd_next_o[b] = col_rd[0];
    assign act_ok_next_o[b]    = act[0];
    assign act_forced_o[b]     = !act_free;
    assign col_forced_o[b]     = !cas_free;
  end

  for (genvar b = HeldBanks; b < NumFlatBanks; b++) begin : g_not_held
    assign col_ok_rd_o[b]      = 1'b0;
    assign col_ok_wr_o[b]      = 1'b0;
    assign act_ok_o[b]         = 1'b0;
    assign pre_ok_o[b]         = 1'b0;
    assign col_ok_rd_next_o[b] = 1'b0;
    assign act_ok_next_o[b]    = 1'b0;
    assign act_forced_o[b]     = 1'b1;
    assign col_forced_o[b]     = 1'b1;
  end

  // Rank summaries
  always_comb begin
    all_closed_o = '1;
    all_act_ok_o = '0;
    preab_ok_o   = '0;
    sb_closed_o  = '1;
    sb_act_ok_o  = '0;
    sb_pre_ok_o  = '0;
    any_ok_o     = '0;
    ref_ok_o     = '0;
    exit_ok_o    = '0;
    for (int unsigned r = 0; r < Ranks; r++) begin
      all_closed_o[r] = 1'b1;
      all_act_ok_o[r] = 1'b1;
      preab_ok_o[r]   = 1'b1;
      for (int unsigned k = 0; k < MaxBanks; k++) begin
        sb_closed_o[r][k] = 1'b1;
        sb_act_ok_o[r][k] = 1'b1;
        sb_pre_ok_o[r][k] = 1'b1;
      end
      for (int unsigned g = 0; g < MaxBankGroups; g++) begin
        for (int unsigned k = 0; k < MaxBanks; k++) begin
          int unsigned b;
          logic        act_ready;
          logic        pre_ready;
          b                 = (r * MaxBankGroups + g) * MaxBanks + k;
          act_ready         = !ap_pending_q[b] && act_cnt_q[b] <= cnt_t'(1);
          pre_ready         = !open_q[b] || pre_cnt_q[b] <= cnt_t'(1);
          all_closed_o[r]   = all_closed_o[r] && !open_q[b];
          all_act_ok_o[r]   = all_act_ok_o[r] && act_ready;
          preab_ok_o[r]     = preab_ok_o[r] && pre_ready;
          sb_closed_o[r][k] = sb_closed_o[r][k] && !open_q[b];
          sb_act_ok_o[r][k] = sb_act_ok_o[r][k] && act_ready;
          sb_pre_ok_o[r][k] = sb_pre_ok_o[r][k] && pre_ready;
        end
      end
      any_ok_o[r] = any_rank_q[r] <= cnt_t'(1);
      ref_ok_o[r] = ref_rank_q[r] <= cnt_t'(1);
      exit_ok_o[r] = exit_rank_q[r] <= cnt_t'(1);
      preab_ok_o[r] = preab_ok_o[r] && !all_closed_o[r] && any_ok_o[r] && pre_rank_q[r] <= cnt_t'(1);
      for (int unsigned k = 0; k < MaxBanks; k++) begin
        sb_pre_ok_o[r][k] = sb_pre_ok_o[r][k] && !sb_closed_o[r][k] && any_ok_o[r]
                          && pre_rank_q[r] <= cnt_t'(1);
      end
    end
  end

  always_comb begin
    close_o                    = '0;
    bank_open_o                = '0;
    close_o[HeldBanks-1:0]     = close;
    bank_open_o[HeldBanks-1:0] = open_q;
  end

  // The DIMM may hold banks open or refreshing that we think closed, so the recovery PREab waits
  // for every counter of the rank, refresh and RFM included
  always_comb begin
    close_ok_o = '1;
    for (int unsigned r = 0; r < Ranks; r++) begin
      close_ok_o[r] = any_rank_q[r] == '0 && pre_rank_q[r] == '0;
      for (int unsigned i = 0; i < MaxBankGroups * MaxBanks; i++) begin
        int unsigned b;
        b = r * MaxBankGroups * MaxBanks + i;
        close_ok_o[r] = close_ok_o[r] && pre_cnt_q[b] == '0 && act_cnt_q[b] == '0
                     && !ap_pending_q[b];
      end
    end
  end

  `SF_ASSERT_NEVER(ActOpenBank, |(act_here & open_q), clk_i, rst_ni)
  `SF_ASSERT_NEVER(CasClosedBank, col_valid && !bank_open_o[col_bank], clk_i, rst_ni)
  `SF_ASSERT_NEVER(
      RankNotHeld,
      (row_valid && 32'(row.rank) >= Ranks) || (col_valid && 32'(col_pick_i.addr.rank) >= Ranks),
      clk_i, rst_ni)
  `SF_ASSERT_NEVER(ActEarly, |(act_here & act_busy()), clk_i, rst_ni)

  function automatic logic [HeldBanks-1:0] act_busy();
    logic [HeldBanks-1:0] busy;
    for (int unsigned b = 0; b < HeldBanks; b++) begin
      busy[b] = act_cnt_q[b] != '0 || ap_pending_q[b];
    end
    return busy;
  endfunction

endmodule
