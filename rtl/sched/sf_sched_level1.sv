// Level 1 of stage 2 for one queue side. The stage-1 candidates are sorted into groups by their
// rank and bank group, and each group registers one column winner and one row winner for level
// 2: the oldest class first, then a find-first that starts after the entry that last won at
// level 2. Candidates busy in the level-1 masks, entries the column slot has just taken and
// writes outside the coming batch are left out, so a busy winner rarely blocks its group.
`include "sf_assert.svh"

module sf_sched_level1
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned N        = NumRdEntries,
    localparam int unsigned SelWidth = $clog2(N)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 results and the entries' bank fields
    input logic       [N-1:0] col_ready_i,
    input logic       [N-1:0] col_top_i,
    input logic       [N-1:0] col_over_i,
    input logic       [N-1:0] row_ready_i,
    input logic       [N-1:0] row_top_i,
    input logic       [N-1:0] row_over_i,
    input logic       [N-1:0] row_act_i,
    input logic       [N-1:0] other_hit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_addr_t [N-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // The side as it will stand in the next cycle: entries open, host writes that count toward
    // the batch, and whether the side is in mode
    input logic [N-1:0] open_i,
    input logic [N-1:0] counted_i,
    input logic         in_mode_i,

    // Level-1 busy masks of this side, and entries the column slot took in the last two cycles
    input logic [NumFlatBanks-1:0] col_busy_i,
    input logic [    MaxRanks-1:0] switch_i,
    input logic [NumFlatBanks-1:0] act_busy_i,
    input logic [NumFlatBanks-1:0] pre_busy_i,
    input logic [    MaxRanks-1:0] ppd_i,
    input logic [           N-1:0] taken_i,

    // Level-2 winners of this side in this cycle, in the side index width
    input logic                    col_won_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SideIdxWidth-1:0] col_won_idx_i,
    input logic                    row_won_i,
    input logic [SideIdxWidth-1:0] row_won_idx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output col_win_t [NumRankBgs-1:0] col_o,
    output row_win_t [NumRankBgs-1:0] row_o
);

  // ---------------------------------------------------------------------------
  // Candidates clear of the picks level 1 knows
  // ---------------------------------------------------------------------------

  logic [N-1:0] col_ok;
  logic [N-1:0] row_ok;

  for (genvar e = 0; e < N; e++) begin : g_ok
    logic [FlatBankWidth-1:0] bank;
    logic [    RankWidth-1:0] rank;
    logic                     row_busy;
    assign bank = flat_bank(addr_i[e]);
    assign rank = addr_i[e].rank;
    assign row_busy = row_act_i[e] ? act_busy_i[bank] : (pre_busy_i[bank] || ppd_i[rank]);
    assign col_ok[e] = col_ready_i[e] && open_i[e] && !taken_i[e] && !col_busy_i[bank]
                    && !switch_i[rank];
    assign row_ok[e] = row_ready_i[e] && open_i[e] && (in_mode_i || row_act_i[e]) && !row_busy;
  end

  // ---------------------------------------------------------------------------
  // Rotating start, shared by the groups of a slot
  // ---------------------------------------------------------------------------

  logic                col_last_valid_q;
  logic [SelWidth-1:0] col_last_q;
  logic                row_last_valid_q;
  logic [SelWidth-1:0] row_last_q;
  logic [       N-1:0] col_start;
  logic [       N-1:0] row_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_last_valid_q <= 1'b0;
      col_last_q       <= '0;
      row_last_valid_q <= 1'b0;
      row_last_q       <= '0;
    end else begin
      if (col_won_i) begin
        col_last_valid_q <= 1'b1;
        col_last_q       <= col_won_idx_i[SelWidth-1:0];
      end
      if (row_won_i) begin
        row_last_valid_q <= 1'b1;
        row_last_q       <= row_won_idx_i[SelWidth-1:0];
      end
    end
  end

  assign col_start[0] = 1'b0;
  assign row_start[0] = 1'b0;
  for (genvar e = 1; e < N; e++) begin : g_start
    assign col_start[e] = col_last_valid_q && col_last_q < SelWidth'(unsigned'(e));
    assign row_start[e] = row_last_valid_q && row_last_q < SelWidth'(unsigned'(e));
  end

  // ---------------------------------------------------------------------------
  // One search per group and slot
  // ---------------------------------------------------------------------------

  col_win_t [NumRankBgs-1:0] col_d;
  row_win_t [NumRankBgs-1:0] row_d;

  for (genvar g = 0; g < NumRankBgs; g++) begin : g_group
    logic [        N-1:0]        member;
    logic [        N-1:0]        col_all;
    logic [        N-1:0]        col_pri;
    logic [        N-1:0]        col_req;
    logic [        N-1:0]        col_hot;
    logic [ SelWidth-1:0]        col_idx;
    logic                        col_valid;
    logic [        N-1:0]        row_all;
    logic [        N-1:0]        row_pri;
    logic [        N-1:0]        row_old;
    logic [        N-1:0]        row_req;
    logic [        N-1:0]        row_hot;
    logic [ SelWidth-1:0]        row_idx;
    logic                        row_valid;
    logic [BankWidth-1:0][N-1:0] bank_bit;
    logic [BankWidth-1:0]        col_bank;
    logic [BankWidth-1:0]        row_bank;

    for (genvar e = 0; e < N; e++) begin : g_member
      assign member[e] = {addr_i[e].rank, addr_i[e].bg} == RankBgWidth'(unsigned'(g));
      for (genvar i = 0; i < BankWidth; i++) begin : g_bit
        assign bank_bit[i][e] = addr_i[e].bank[i];
      end
    end

    for (genvar i = 0; i < BankWidth; i++) begin : g_bank
      assign col_bank[i] = |(col_hot & bank_bit[i]);
      assign row_bank[i] = |(row_hot & bank_bit[i]);
    end

    // Column: top class, then any
    assign col_all = col_ok & member;
    assign col_pri = col_all & col_top_i;
    assign col_req = (|col_pri) ? col_pri : col_all;

    sf_ffs #(
        .N(N)
    ) u_col (
        .req_i       (col_req),
        .start_mask_i(col_start),
        .valid_o     (col_valid),
        .onehot_o    (col_hot),
        .idx_o       (col_idx)
    );

    // Row: over age, then top class, then any
    assign row_all = row_ok & member;
    assign row_pri = row_all & row_top_i;
    assign row_old = row_all & row_over_i;
    assign row_req = (|row_old) ? row_old : (|row_pri) ? row_pri : row_all;

    sf_ffs #(
        .N(N)
    ) u_row (
        .req_i       (row_req),
        .start_mask_i(row_start),
        .valid_o     (row_valid),
        .onehot_o    (row_hot),
        .idx_o       (row_idx)
    );

    always_comb begin
      col_d[g]                   = '0;
      col_d[g].valid             = col_valid;
      col_d[g].idx[SelWidth-1:0] = col_idx;
      col_d[g].bank              = col_bank;
      col_d[g].top               = |col_pri;
      col_d[g].over              = |(col_hot & col_over_i);
      col_d[g].other_hit         = |(col_hot & other_hit_i);
      col_d[g].counted           = |(col_hot & counted_i);
      row_d[g]                   = '0;
      row_d[g].valid             = row_valid;
      row_d[g].idx[SelWidth-1:0] = row_idx;
      row_d[g].bank              = row_bank;
      row_d[g].top               = |row_pri;
      row_d[g].over              = |row_old;
      row_d[g].act               = |(row_hot & row_act_i);
      row_d[g].counted           = |(row_hot & counted_i);
    end

    `SF_ASSERT(ColWinOneHot, $onehot0(col_hot), clk_i, rst_ni)
    `SF_ASSERT(RowWinOneHot, $onehot0(row_hot), clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_o <= '0;
      row_o <= '0;
    end else begin
      col_o <= col_d;
      row_o <= row_d;
    end
  end

endmodule
