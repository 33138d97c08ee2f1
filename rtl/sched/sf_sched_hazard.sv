// Hazard state of stage 2. Stage 1 sees the bank and rank timing two picks late, so in the cycle
// of every pick we decode the winner's bank, bank group and rank (and every rank-level command)
// into registered busy masks per bank and per rank. In the next cycle each candidate looks its own
// registered bank up in them, so no address of a candidate is compared with a pick in the loop.
`include "sf_assert.svh"

module sf_sched_hazard
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter int unsigned RdEntries = NumRdEntries,
    parameter int unsigned WrEntries = NumWrEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the spacings between neighbouring picks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_cfg_t timing_cfg_i,

    // Picks of this cycle and of the last one, of which the bank fields are used. A power-state
    // command or a join refresh goes out beside the picks (row_side_i), never with a row pick.
    input col_pick_t col_i,
    input row_pick_t row_i,
    input row_pick_t row_side_i,
    input col_pick_t col_q_i,
    input row_pick_t row_q_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RdEntries-1:0] rd_pick_i,
    input logic [WrEntries-1:0] wr_pick_i,

    // Activate room that stage 1 will see in the next cycle
    input logic [MaxRanks-1:0][2:0] faw_room_i,

    // Candidates, with their registered bank fields
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_addr_t [RdEntries-1:0] rd_addr_i,
    input logic       [RdEntries-1:0] rd_row_act_i,
    input dram_addr_t [WrEntries-1:0] wr_addr_i,
    input logic       [WrEntries-1:0] wr_row_act_i,
    input dram_addr_t                 fresh_addr_i,
    input phy_row_t   [ MaxRanks-1:0] rank_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Candidates clear of the picks that stage 1 has not seen
    output logic [RdEntries-1:0] rd_col_ok_o,
    output logic [RdEntries-1:0] rd_row_ok_o,
    output logic [WrEntries-1:0] wr_col_ok_o,
    output logic [WrEntries-1:0] wr_row_ok_o,
    output logic                 fresh_ok_o,
    output logic [ MaxRanks-1:0] rank_ok_o
);

  // ---------------------------------------------------------------------------
  // Spacings against the next cycle (gap 1) and the one after (gap 2)
  // ---------------------------------------------------------------------------

  // Column spacing from a pick to a candidate side: other rank, other bank group, same bank group
  function automatic logic [2:0] cas_spacing(input logic prev_write, input logic cand_write,
                                             input cnt_t gap);
    cnt_t same_bg;
    cnt_t other_bg;
    cnt_t other_rank;
    cnt_t rtw;
    cnt_t rtr;
    rtw = cnt_t'(timing_cfg_i.rtw);
    rtr = cnt_t'(timing_cfg_i.rtr);
    if (prev_write == cand_write) begin
      same_bg    = cand_write ? cnt_t'(timing_cfg_i.ccd_l_wr) : cnt_t'(timing_cfg_i.ccd_l);
      other_bg   = cnt_t'(timing_cfg_i.ccd_s);
      other_rank = rtr;
    end else if (prev_write) begin
      same_bg    = cnt_t'(timing_cfg_i.wtr_l);
      other_bg   = cnt_t'(timing_cfg_i.wtr_s);
      other_rank = rtr;
    end else begin
      same_bg    = rtw;
      other_bg   = rtw;
      other_rank = (rtw > rtr) ? rtw : rtr;
    end
    return {other_rank > gap, other_bg > gap, same_bg > gap};
  endfunction

  // Per candidate side and gap, indexed [side][gap - 1], for a read pick and a write pick
  logic [1:0][1:0][2:0] cas_after_rd;
  logic [1:0][1:0][2:0] cas_after_wr;
  logic [1:0]           rrd_l_gap;
  logic [1:0]           rrd_s_gap;
  logic [1:0]           ppd_gap;

  for (genvar s = 0; s < 2; s++) begin : g_side
    for (genvar g = 0; g < 2; g++) begin : g_gap
      assign cas_after_rd[s][g] = cas_spacing(1'b0, s == 1, cnt_t'(g + 1));
      assign cas_after_wr[s][g] = cas_spacing(1'b1, s == 1, cnt_t'(g + 1));
    end
  end

  for (genvar g = 0; g < 2; g++) begin : g_row_gap
    assign rrd_l_gap[g] = cnt_t'(timing_cfg_i.rrd_l) > cnt_t'(g + 1);
    assign rrd_s_gap[g] = cnt_t'(timing_cfg_i.rrd_s) > cnt_t'(g + 1);
    assign ppd_gap[g]   = cnt_t'(timing_cfg_i.ppd) > cnt_t'(g + 1);
  end

  // ---------------------------------------------------------------------------
  // Decode of one pick pair into bank and rank masks
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [1:0][NumFlatBanks-1:0]      col;    // column candidates of the read and write side
    logic [NumFlatBanks-1:0]           act;
    logic [NumFlatBanks-1:0]           pre;
    logic [MaxRanks-1:0]               level;  // rank-level row command sent to the rank
    logic [MaxRanks-1:0]               any;    // any command to the rank
    logic [MaxRanks-1:0][MaxBanks-1:0] index;  // any command to the rank and bank index
    logic [MaxRanks-1:0]               ppd;    // PRE spacing still running in the rank
  } busy_t;

  // The decode reads the bank fields of the records
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic busy_t decode(input col_pick_t col, input row_pick_t prev, input int gap);
    busy_t            busy;
    logic             col_v;
    logic             row_v;
    logic             level;
    logic             sb;
    logic             act;
    logic             pre;
    logic  [1:0][2:0] cas;
    col_v = col.valid;
    row_v = prev.valid && prev.cmd.op != ROW_NOP;
    level = row_is_rank_level(prev.cmd.op);
    sb    = row_is_same_bank(prev.cmd.op);
    act   = prev.valid && prev.cmd.op == ROW_ACT;
    pre = prev.valid && prev.cmd.op inside {ROW_PRE, ROW_PRESB, ROW_PREAB};
    for (int unsigned s = 0; s < 2; s++) begin
      cas[s] = col.write ? cas_after_wr[s][gap-1] : cas_after_rd[s][gap-1];
    end
    busy = '0;
    for (int unsigned r = 0; r < MaxRanks; r++) begin
      logic col_rank;
      logic row_rank;
      col_rank = col_v && col.addr.rank == RankWidth'(r);
      row_rank = row_v && prev.cmd.rank == RankWidth'(r);
      busy.level[r] = row_rank && level;
      busy.any[r] = col_rank || row_rank;
      busy.ppd[r] = row_rank && pre && ppd_gap[gap-1];
      for (int unsigned k = 0; k < MaxBanks; k++) begin
        busy.index[r][k] = (col_rank && col.addr.bank == BankWidth'(k))
                        || (row_rank && prev.cmd.bank == BankWidth'(k));
      end
      for (int unsigned g = 0; g < MaxBankGroups; g++) begin
        logic col_bg;
        logic row_bg;
        col_bg = col_rank && col.addr.bg == BgWidth'(g);
        row_bg = row_rank && prev.cmd.bg == BgWidth'(g);
        for (int unsigned k = 0; k < MaxBanks; k++) begin
          logic [FlatBankWidth-1:0] b;
          logic                     col_bank;
          logic                     row_bank;
          logic                     covered;
          b        = FlatBankWidth'((r * MaxBankGroups + g) * MaxBanks + k);
          col_bank = col_bg && col.addr.bank == BankWidth'(k);
          row_bank = row_bg && !level && prev.cmd.bank == BankWidth'(k);
          covered  = row_rank && level && (!sb || prev.cmd.bank == BankWidth'(k));
          for (int unsigned s = 0; s < 2; s++) begin
            busy.col[s][b] = (col_bank && col.ap) || row_bank || covered
                          || (col_v && (col_rank ? (col_bg ? cas[s][0] : cas[s][1]) : cas[s][2]));
          end
          busy.act[b] = col_bank || row_bank || (row_rank && level)
                     || (row_rank && act && (row_bg ? rrd_l_gap[gap-1] : rrd_s_gap[gap-1]));
          busy.pre[b] = col_bank || row_bank || covered || (row_rank && pre && ppd_gap[gap-1]);
        end
      end
    end
    return busy;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Registered state
  // ---------------------------------------------------------------------------

  // The pick of this cycle is one cycle ahead of the next candidates, the last one two
  busy_t busy_now;
  busy_t busy_last;
  busy_t busy_d;
  busy_t busy_q;

  assign busy_now  = decode(col_i, row_i, 1) | decode('0, row_side_i, 1);
  assign busy_last = decode(col_q_i, row_q_i, 2);

  // ACTs in flight against the window room that stage 1 will see
  logic [MaxRanks-1:0] faw_full;
  always_comb begin
    for (int unsigned r = 0; r < MaxRanks; r++) begin
      logic [2:0] flight;
      flight = 3'(row_i.valid && row_i.cmd.op == ROW_ACT && row_i.cmd.rank == RankWidth'(r))
             + 3'(row_q_i.valid && row_q_i.cmd.op == ROW_ACT && row_q_i.cmd.rank == RankWidth'(r));
      faw_full[r] = faw_room_i[r] <= flight;
    end
  end

  always_comb begin
    busy_d = busy_now | busy_last;
    for (int unsigned b = 0; b < NumFlatBanks; b++) begin
      busy_d.act[b] = busy_d.act[b] || faw_full[b>>(BgWidth+BankWidth)];
    end
  end

  // The same entry stays out for the two cycles until stage 1 sees it issued
  logic [RdEntries-1:0] rd_pick_q;
  logic [WrEntries-1:0] wr_pick_q;
  logic [RdEntries-1:0] rd_taken_q;
  logic [WrEntries-1:0] wr_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      rd_pick_q  <= '0;
      wr_pick_q  <= '0;
      rd_taken_q <= '0;
      wr_taken_q <= '0;
    end else begin
      busy_q     <= busy_d;
      rd_pick_q  <= rd_pick_i;
      wr_pick_q  <= wr_pick_i;
      rd_taken_q <= rd_pick_i | rd_pick_q;
      wr_taken_q <= wr_pick_i | wr_pick_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups by the candidates' own bank
  // ---------------------------------------------------------------------------

  for (genvar e = 0; e < RdEntries; e++) begin : g_rd_ok
    logic [FlatBankWidth-1:0] bank;
    assign bank           = flat_bank(rd_addr_i[e]);
    assign rd_col_ok_o[e] = !busy_q.col[0][bank] && !rd_taken_q[e];
    assign rd_row_ok_o[e] = !(rd_row_act_i[e] ? busy_q.act[bank] : busy_q.pre[bank]);
  end

  for (genvar e = 0; e < WrEntries; e++) begin : g_wr_ok
    logic [FlatBankWidth-1:0] bank;
    assign bank           = flat_bank(wr_addr_i[e]);
    assign wr_col_ok_o[e] = !busy_q.col[1][bank] && !wr_taken_q[e];
    assign wr_row_ok_o[e] = !(wr_row_act_i[e] ? busy_q.act[bank] : busy_q.pre[bank]);
  end

  assign fresh_ok_o = !busy_q.act[flat_bank(fresh_addr_i)];

  // A rank-level command waits for every unseen command to its rank, or to its bank index
  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank_ok
    logic sb;
    logic pre;
    assign sb = row_is_same_bank(rank_cmd_i[r].op);
    assign pre = rank_cmd_i[r].op inside {ROW_PRESB, ROW_PREAB};
    assign rank_ok_o[r] = !(busy_q.level[r] || (sb ? busy_q.index[r][rank_cmd_i[r].bank]
                                                   : busy_q.any[r]) || (pre && busy_q.ppd[r]));
  end

  `SF_ASSERT(RdPickOneHot, $onehot0(rd_pick_i), clk_i, rst_ni)
  `SF_ASSERT(WrPickOneHot, $onehot0(wr_pick_i), clk_i, rst_ni)
  `SF_ASSERT_NEVER(PickBothSides, |rd_pick_i && |wr_pick_i, clk_i, rst_ni)
  `SF_ASSERT_NEVER(SideBesidePick, row_side_i.valid && row_i.valid, clk_i, rst_ni)
  `SF_ASSERT_NEVER(SideBankLevel, row_side_i.valid && row_side_i.cmd.op inside {ROW_ACT, ROW_PRE},
                   clk_i, rst_ni)

endmodule
