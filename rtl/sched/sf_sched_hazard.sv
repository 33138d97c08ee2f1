// Hazard state of stage 2. Its candidates were qualified by stage 1 without the last three picks,
// so in the cycle of every pick we decode the chosen commands by rank, bank group and bank into
// registered busy masks, and the candidates look their own bank up in them. Three sets are kept:
// level 2 holds the picks of the last three cycles, level 1 the two before the next level-2 pick
// that level 1 cannot see yet, and the direct set the last two for commands qualified a cycle late.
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

    // Picks of this cycle as chosen, before a rank command can drop the column pick. A
    // power-state command or a join refresh goes out beside the picks, never with a row pick.
    input col_pick_t col_i,
    input row_pick_t row_i,
    input row_pick_t row_side_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Activate room for the next cycle and for the one after, from this cycle's counters
    input logic [MaxRanks-1:0][2:0] faw_room_i,
    input logic [MaxRanks-1:0][2:0] faw_room_ahead_i,

    output busy_t                 level2_o,
    output busy_t                 level1_o,
    output busy_t                 direct_o,
    output logic  [RdEntries-1:0] rd_taken_o,
    output logic  [WrEntries-1:0] wr_taken_o
);

  localparam int unsigned Gaps = 3;
  localparam int unsigned RdSelWidth = $clog2(RdEntries);
  localparam int unsigned WrSelWidth = $clog2(WrEntries);

  // ---------------------------------------------------------------------------
  // Spacings against gaps of one to three cycles
  // ---------------------------------------------------------------------------

  // Column spacing from a pick to a candidate side: same bank group, other bank group, other rank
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

  // Indexed [side][gap - 1]
  logic [     1:0][Gaps-1:0][2:0] cas_after_rd;
  logic [     1:0][Gaps-1:0][2:0] cas_after_wr;
  logic [Gaps-1:0]                rrd_l_gap;
  logic [Gaps-1:0]                rrd_s_gap;
  logic [Gaps-1:0]                ppd_gap;

  for (genvar s = 0; s < 2; s++) begin : g_side
    for (genvar g = 0; g < Gaps; g++) begin : g_gap
      assign cas_after_rd[s][g] = cas_spacing(1'b0, s == 1, cnt_t'(g + 1));
      assign cas_after_wr[s][g] = cas_spacing(1'b1, s == 1, cnt_t'(g + 1));
    end
  end

  for (genvar g = 0; g < Gaps; g++) begin : g_row_gap
    assign rrd_l_gap[g] = cnt_t'(timing_cfg_i.rrd_l) > cnt_t'(g + 1);
    assign rrd_s_gap[g] = cnt_t'(timing_cfg_i.rrd_s) > cnt_t'(g + 1);
    assign ppd_gap[g]   = cnt_t'(timing_cfg_i.ppd) > cnt_t'(g + 1);
  end

  // ---------------------------------------------------------------------------
  // Decode of one pick pair
  // ---------------------------------------------------------------------------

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
    pre   = prev.valid && prev.cmd.op inside {ROW_PRE, ROW_PRESB, ROW_PREAB};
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
      for (int unsigned s = 0; s < 2; s++) begin
        busy.switch_rank[s][r] = col_v && !col_rank && cas[s][2];
      end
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
                          || (col_rank && (col_bg ? cas[s][0] : cas[s][1]));
          end
          busy.act[b] = col_bank || row_bank || (row_rank && level)
                     || (row_rank && act && (row_bg ? rrd_l_gap[gap-1] : rrd_s_gap[gap-1]));
          busy.pre[b] = col_bank || row_bank || covered;
        end
      end
    end
    return busy;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // The three sets
  // ---------------------------------------------------------------------------

  col_pick_t col_last_q;
  row_pick_t row_last_q;
  busy_t     now_gap1;
  busy_t     now_gap2;
  busy_t     last_gap2;
  busy_t     last_gap3;
  busy_t     level2_d;
  busy_t     level1_d;
  busy_t     direct_d;
  busy_t     level2_q;
  busy_t     level1_q;
  busy_t     direct_q;

  assign now_gap1  = decode(col_i, row_i, 1) | decode('0, row_side_i, 1);
  assign now_gap2  = decode(col_i, row_i, 2) | decode('0, row_side_i, 2);
  assign last_gap2 = decode(col_last_q, row_last_q, 2);
  assign last_gap3 = decode(col_last_q, row_last_q, 3);

  // ACTs of this cycle and the last one against the room the counters give. The room for the
  // cycle after next serves level 1, which looks its masks up one cycle ahead of the pick.
  logic [MaxRanks-1:0] faw_full;
  logic [MaxRanks-1:0] faw_full_ahead;

  always_comb begin
    for (int unsigned r = 0; r < MaxRanks; r++) begin
      logic [2:0] flight;
      flight = 3'(row_i.valid && row_i.cmd.op == ROW_ACT && row_i.cmd.rank == RankWidth'(r))
             + 3'(row_last_q.valid && row_last_q.cmd.op == ROW_ACT
                  && row_last_q.cmd.rank == RankWidth'(r));
      faw_full[r] = faw_room_i[r] <= flight;
      faw_full_ahead[r] = faw_room_ahead_i[r] <= flight;
    end
  end

  always_comb begin
    level2_d = now_gap1 | level1_q;
    level1_d = now_gap2 | last_gap3;
    direct_d = now_gap1 | last_gap2;
    for (int unsigned b = 0; b < NumFlatBanks; b++) begin
      level2_d.act[b] = level2_d.act[b] || faw_full[b>>(BgWidth+BankWidth)];
      direct_d.act[b] = direct_d.act[b] || faw_full[b>>(BgWidth+BankWidth)];
      level1_d.act[b] = level1_d.act[b] || faw_full_ahead[b>>(BgWidth+BankWidth)];
    end
  end

  // Entries the column slot took in this cycle and the last, left out by level 1
  logic [RdEntries-1:0] rd_taken_d;
  logic [WrEntries-1:0] wr_taken_d;

  always_comb begin
    rd_taken_d = '0;
    wr_taken_d = '0;
    if (col_i.valid && !col_i.write) begin
      rd_taken_d[col_i.idx[RdSelWidth-1:0]] = 1'b1;
    end
    if (col_last_q.valid && !col_last_q.write) begin
      rd_taken_d[col_last_q.idx[RdSelWidth-1:0]] = 1'b1;
    end
    if (col_i.valid && col_i.write) begin
      wr_taken_d[col_i.idx[WrSelWidth-1:0]] = 1'b1;
    end
    if (col_last_q.valid && col_last_q.write) begin
      wr_taken_d[col_last_q.idx[WrSelWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_last_q <= '0;
      row_last_q <= '0;
      level2_q   <= '0;
      level1_q   <= '0;
      direct_q   <= '0;
      rd_taken_o <= '0;
      wr_taken_o <= '0;
    end else begin
      col_last_q <= col_i;
      row_last_q <= row_side_i.valid ? row_side_i : row_i;
      level2_q   <= level2_d;
      level1_q   <= level1_d;
      direct_q   <= direct_d;
      rd_taken_o <= rd_taken_d;
      wr_taken_o <= wr_taken_d;
    end
  end

  assign level2_o = level2_q;
  assign level1_o = level1_q;
  assign direct_o = direct_q;

  // Every pick held by the direct set is also held by the level-2 set
  `SF_ASSERT(DirectInLevel2, (direct_q.act & ~level2_q.act) == '0, clk_i, rst_ni)
  `SF_ASSERT_NEVER(SideBesidePick, row_side_i.valid && row_i.valid, clk_i, rst_ni)
  `SF_ASSERT_NEVER(SideBankLevel, row_side_i.valid && row_side_i.cmd.op inside {ROW_ACT, ROW_PRE},
                   clk_i, rst_ni)

endmodule
