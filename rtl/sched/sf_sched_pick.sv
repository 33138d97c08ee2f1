// Stage 2 of the pick: one column and one row command across banks per cycle.
// Candidates come registered from stage 1, so we drop those that the hazard state of the two
// picks stage 1 has not seen yet marks busy, then take the oldest age class with a rotating
// priority. Forced rank commands win the row slot, then over-age requests, then the rest.
`include "sf_assert.svh"

module sf_sched_pick
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned RdEntries  = NumRdEntries,
    parameter  int unsigned WrEntries  = NumWrEntries,
    localparam int unsigned RdFfsWidth = $clog2(RdEntries),
    localparam int unsigned WrFfsWidth = $clog2(WrEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the spacings between neighbouring picks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_cfg_t  timing_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input page_policy_e page_policy_i,
    input logic         enable_i,
    input logic         bank_enable_i,
    input logic         write_mode_i,

    // Read side stage 1
    input logic       [RdEntries-1:0]                rd_col_ready_i,
    input logic       [RdEntries-1:0]                rd_col_top_i,
    input logic       [RdEntries-1:0]                rd_row_ready_i,
    input logic       [RdEntries-1:0]                rd_row_top_i,
    input logic       [RdEntries-1:0]                rd_row_over_i,
    input logic       [RdEntries-1:0]                rd_row_act_i,
    input logic       [RdEntries-1:0]                rd_other_hit_i,
    input dram_addr_t [RdEntries-1:0]                rd_addr_i,
    input logic       [RdEntries-1:0][SlotWidth-1:0] rd_slot_i,

    // Write side stage 1
    input logic       [WrEntries-1:0]                wr_col_ready_i,
    input logic       [WrEntries-1:0]                wr_col_top_i,
    input logic       [WrEntries-1:0]                wr_row_ready_i,
    input logic       [WrEntries-1:0]                wr_row_top_i,
    input logic       [WrEntries-1:0]                wr_row_over_i,
    input logic       [WrEntries-1:0]                wr_row_act_i,
    input logic       [WrEntries-1:0]                wr_other_hit_i,
    input dram_addr_t [WrEntries-1:0]                wr_addr_i,
    input logic       [WrEntries-1:0][SlotWidth-1:0] wr_slot_i,

    // ACT for a host read still in the enqueue stage; its column is not needed
    input logic                          fresh_act_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input dram_addr_t                    fresh_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [SideIdxWidth-1:0] fresh_idx_i,

    // Rank-level commands and activate window
    input phy_row_t    [MaxRanks-1:0]      rank_cmd_i,
    input rank_level_e [MaxRanks-1:0]      rank_level_i,
    input logic        [MaxRanks-1:0][2:0] faw_room_i,

    // Power-state command or join refresh sent in this cycle, and the picks of the last cycle
    input row_pick_t row_side_i,
    input col_pick_t col_q_i,
    input row_pick_t row_q_i,

    output col_pick_t                 col_pick_o,
    output logic      [SlotWidth-1:0] col_slot_o,
    output row_pick_t                 row_pick_o
);

  // Candidates clear of the unseen picks
  logic      [RdEntries-1:0] rd_col_ok;
  logic      [RdEntries-1:0] rd_row_ok;
  logic      [WrEntries-1:0] wr_col_ok;
  logic      [WrEntries-1:0] wr_row_ok;
  logic                      fresh_ok;
  logic      [ MaxRanks-1:0] rank_ok;
  logic      [RdEntries-1:0] rd_picked;
  logic      [WrEntries-1:0] wr_picked;
  col_pick_t                 col_d;
  row_pick_t                 row_d;

  sf_sched_hazard #(
      .RdEntries(RdEntries),
      .WrEntries(WrEntries)
  ) u_hazard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing_cfg_i(timing_cfg_i),
      .col_i       (col_d),
      .row_i       (row_d),
      .row_side_i  (row_side_i),
      .col_q_i     (col_q_i),
      .row_q_i     (row_q_i),
      .rd_pick_i   (rd_picked),
      .wr_pick_i   (wr_picked),
      .faw_room_i  (faw_room_i),
      .rd_addr_i   (rd_addr_i),
      .rd_row_act_i(rd_row_act_i),
      .wr_addr_i   (wr_addr_i),
      .wr_row_act_i(wr_row_act_i),
      .fresh_addr_i(fresh_addr_i),
      .rank_cmd_i  (rank_cmd_i),
      .rd_col_ok_o (rd_col_ok),
      .rd_row_ok_o (rd_row_ok),
      .wr_col_ok_o (wr_col_ok),
      .wr_row_ok_o (wr_row_ok),
      .fresh_ok_o  (fresh_ok),
      .rank_ok_o   (rank_ok)
  );

  logic col_allowed;
  logic row_allowed;
  assign col_allowed = enable_i && bank_enable_i;
  assign row_allowed = enable_i && bank_enable_i;

  logic [RdEntries-1:0] rd_col_all;
  logic [RdEntries-1:0] rd_col_pri;
  logic [RdEntries-1:0] rd_row_all;
  logic [RdEntries-1:0] rd_row_pri;
  logic [RdEntries-1:0] rd_row_old;
  logic [WrEntries-1:0] wr_col_all;
  logic [WrEntries-1:0] wr_col_pri;
  logic [WrEntries-1:0] wr_row_all;
  logic [WrEntries-1:0] wr_row_pri;
  logic [WrEntries-1:0] wr_row_old;

  // The side out of mode may only open closed banks, and only when the side in mode has no
  // row command, so the rows of the next batch are open by the time the mode turns
  assign rd_col_all = {RdEntries{col_allowed && !write_mode_i}} & rd_col_ready_i & rd_col_ok;
  assign rd_col_pri = rd_col_all & rd_col_top_i;
  assign rd_row_all = {RdEntries{row_allowed}} & rd_row_ready_i & rd_row_ok
                    & (write_mode_i ? rd_row_act_i : '1);
  assign rd_row_pri = {RdEntries{!write_mode_i}} & rd_row_all & rd_row_top_i;
  assign rd_row_old = {RdEntries{!write_mode_i}} & rd_row_all & rd_row_over_i;
  assign wr_col_all = {WrEntries{col_allowed && write_mode_i}} & wr_col_ready_i & wr_col_ok;
  assign wr_col_pri = wr_col_all & wr_col_top_i;
  assign wr_row_all = {WrEntries{row_allowed}} & wr_row_ready_i & wr_row_ok
                    & (write_mode_i ? '1 : wr_row_act_i);
  assign wr_row_pri = {WrEntries{write_mode_i}} & wr_row_all & wr_row_top_i;
  assign wr_row_old = {WrEntries{write_mode_i}} & wr_row_all & wr_row_over_i;

  // ---------------------------------------------------------------------------
  // Rotating priority within the chosen class
  // ---------------------------------------------------------------------------

  logic [RdEntries-1:0] rd_col_start_q;
  logic [RdEntries-1:0] rd_row_start_q;
  logic [WrEntries-1:0] wr_col_start_q;
  logic [WrEntries-1:0] wr_row_start_q;

  logic rd_col_pri_v;
  logic rd_col_all_v;
  logic rd_row_pri_v;
  logic rd_row_all_v;
  logic rd_row_old_v;
  logic [RdEntries-1:0] rd_col_pri_oh;
  logic [RdEntries-1:0] rd_col_all_oh;
  logic [RdEntries-1:0] rd_row_pri_oh;
  logic [RdEntries-1:0] rd_row_all_oh;
  logic [RdEntries-1:0] rd_row_old_oh;
  logic [RdFfsWidth-1:0] rd_col_pri_idx;
  logic [RdFfsWidth-1:0] rd_col_all_idx;
  logic [RdFfsWidth-1:0] rd_row_pri_idx;
  logic [RdFfsWidth-1:0] rd_row_all_idx;
  logic [RdFfsWidth-1:0] rd_row_old_idx;
  logic wr_col_pri_v;
  logic wr_col_all_v;
  logic wr_row_pri_v;
  logic wr_row_all_v;
  logic wr_row_old_v;
  logic [WrEntries-1:0] wr_col_pri_oh;
  logic [WrEntries-1:0] wr_col_all_oh;
  logic [WrEntries-1:0] wr_row_pri_oh;
  logic [WrEntries-1:0] wr_row_all_oh;
  logic [WrEntries-1:0] wr_row_old_oh;
  logic [WrFfsWidth-1:0] wr_col_pri_idx;
  logic [WrFfsWidth-1:0] wr_col_all_idx;
  logic [WrFfsWidth-1:0] wr_row_pri_idx;
  logic [WrFfsWidth-1:0] wr_row_all_idx;
  logic [WrFfsWidth-1:0] wr_row_old_idx;

  sf_ffs #(
      .N(RdEntries)
  ) u_rd_col_pri (
      .req_i       (rd_col_pri),
      .start_mask_i(rd_col_start_q),
      .valid_o     (rd_col_pri_v),
      .onehot_o    (rd_col_pri_oh),
      .idx_o       (rd_col_pri_idx)
  );
  sf_ffs #(
      .N(RdEntries)
  ) u_rd_col_all (
      .req_i       (rd_col_all),
      .start_mask_i(rd_col_start_q),
      .valid_o     (rd_col_all_v),
      .onehot_o    (rd_col_all_oh),
      .idx_o       (rd_col_all_idx)
  );
  sf_ffs #(
      .N(RdEntries)
  ) u_rd_row_old (
      .req_i       (rd_row_old),
      .start_mask_i(rd_row_start_q),
      .valid_o     (rd_row_old_v),
      .onehot_o    (rd_row_old_oh),
      .idx_o       (rd_row_old_idx)
  );
  sf_ffs #(
      .N(RdEntries)
  ) u_rd_row_pri (
      .req_i       (rd_row_pri),
      .start_mask_i(rd_row_start_q),
      .valid_o     (rd_row_pri_v),
      .onehot_o    (rd_row_pri_oh),
      .idx_o       (rd_row_pri_idx)
  );
  sf_ffs #(
      .N(RdEntries)
  ) u_rd_row_all (
      .req_i       (rd_row_all),
      .start_mask_i(rd_row_start_q),
      .valid_o     (rd_row_all_v),
      .onehot_o    (rd_row_all_oh),
      .idx_o       (rd_row_all_idx)
  );
  sf_ffs #(
      .N(WrEntries)
  ) u_wr_col_pri (
      .req_i       (wr_col_pri),
      .start_mask_i(wr_col_start_q),
      .valid_o     (wr_col_pri_v),
      .onehot_o    (wr_col_pri_oh),
      .idx_o       (wr_col_pri_idx)
  );
  sf_ffs #(
      .N(WrEntries)
  ) u_wr_col_all (
      .req_i       (wr_col_all),
      .start_mask_i(wr_col_start_q),
      .valid_o     (wr_col_all_v),
      .onehot_o    (wr_col_all_oh),
      .idx_o       (wr_col_all_idx)
  );
  sf_ffs #(
      .N(WrEntries)
  ) u_wr_row_old (
      .req_i       (wr_row_old),
      .start_mask_i(wr_row_start_q),
      .valid_o     (wr_row_old_v),
      .onehot_o    (wr_row_old_oh),
      .idx_o       (wr_row_old_idx)
  );
  sf_ffs #(
      .N(WrEntries)
  ) u_wr_row_pri (
      .req_i       (wr_row_pri),
      .start_mask_i(wr_row_start_q),
      .valid_o     (wr_row_pri_v),
      .onehot_o    (wr_row_pri_oh),
      .idx_o       (wr_row_pri_idx)
  );
  sf_ffs #(
      .N(WrEntries)
  ) u_wr_row_all (
      .req_i       (wr_row_all),
      .start_mask_i(wr_row_start_q),
      .valid_o     (wr_row_all_v),
      .onehot_o    (wr_row_all_oh),
      .idx_o       (wr_row_all_idx)
  );

  // Winners per side
  logic                  rd_col_v;
  logic [ RdEntries-1:0] rd_col_oh;
  logic [RdFfsWidth-1:0] rd_col_idx;
  logic                  wr_col_v;
  logic [ WrEntries-1:0] wr_col_oh;
  logic [WrFfsWidth-1:0] wr_col_idx;
  logic                  rd_row_v;
  logic                  rd_row_old_win;
  logic [ RdEntries-1:0] rd_row_oh;
  logic [RdFfsWidth-1:0] rd_row_idx;
  logic                  wr_row_v;
  logic                  wr_row_old_win;
  logic [ WrEntries-1:0] wr_row_oh;
  logic [WrFfsWidth-1:0] wr_row_idx;

  assign rd_col_v = rd_col_all_v;
  assign rd_col_oh = rd_col_pri_v ? rd_col_pri_oh : rd_col_all_oh;
  assign rd_col_idx = rd_col_pri_v ? rd_col_pri_idx : rd_col_all_idx;
  assign wr_col_v = wr_col_all_v;
  assign wr_col_oh = wr_col_pri_v ? wr_col_pri_oh : wr_col_all_oh;
  assign wr_col_idx = wr_col_pri_v ? wr_col_pri_idx : wr_col_all_idx;
  assign rd_row_v = rd_row_all_v;
  assign rd_row_old_win = rd_row_old_v;
  assign rd_row_oh = rd_row_old_v ? rd_row_old_oh : rd_row_pri_v ? rd_row_pri_oh : rd_row_all_oh;
  assign rd_row_idx = rd_row_old_v ? rd_row_old_idx : rd_row_pri_v ? rd_row_pri_idx : rd_row_all_idx;
  assign wr_row_v = wr_row_all_v;
  assign wr_row_old_win = wr_row_old_v;
  assign wr_row_oh = wr_row_old_v ? wr_row_old_oh : wr_row_pri_v ? wr_row_pri_oh : wr_row_all_oh;
  assign wr_row_idx = wr_row_old_v ? wr_row_old_idx : wr_row_pri_v ? wr_row_pri_idx : wr_row_all_idx;

  // Winning entry fields
  typedef struct packed {
    dram_addr_t           addr;
    logic [SlotWidth-1:0] slot;
  } col_field_t;

  typedef logic [RdEntries-1:0][$bits(col_field_t)-1:0] rd_col_bits_t;
  typedef logic [WrEntries-1:0][$bits(col_field_t)-1:0] wr_col_bits_t;
  typedef logic [RdEntries-1:0][DramAddrWidth-1:0] rd_addr_bits_t;
  typedef logic [WrEntries-1:0][DramAddrWidth-1:0] wr_addr_bits_t;

  col_field_t [RdEntries-1:0] rd_col_fields;
  col_field_t [WrEntries-1:0] wr_col_fields;
  col_field_t                 rd_col_field;
  col_field_t                 wr_col_field;
  dram_addr_t                 rd_row_addr;
  dram_addr_t                 wr_row_addr;

  for (genvar e = 0; e < RdEntries; e++) begin : g_rd_fields
    assign rd_col_fields[e].addr = rd_addr_i[e];
    assign rd_col_fields[e].slot = rd_slot_i[e];
  end

  for (genvar e = 0; e < WrEntries; e++) begin : g_wr_fields
    assign wr_col_fields[e].addr = wr_addr_i[e];
    assign wr_col_fields[e].slot = wr_slot_i[e];
  end

  sf_onehot_select #(
      .N    (RdEntries),
      .Width($bits(col_field_t))
  ) u_rd_col_field (
      .onehot_i(rd_col_oh),
      .data_i  (rd_col_bits_t'(rd_col_fields)),
      .data_o  (rd_col_field)
  );

  sf_onehot_select #(
      .N    (WrEntries),
      .Width($bits(col_field_t))
  ) u_wr_col_field (
      .onehot_i(wr_col_oh),
      .data_i  (wr_col_bits_t'(wr_col_fields)),
      .data_o  (wr_col_field)
  );

  sf_onehot_select #(
      .N    (RdEntries),
      .Width(DramAddrWidth)
  ) u_rd_row_addr (
      .onehot_i(rd_row_oh),
      .data_i  (rd_addr_bits_t'(rd_addr_i)),
      .data_o  (rd_row_addr)
  );

  sf_onehot_select #(
      .N    (WrEntries),
      .Width(DramAddrWidth)
  ) u_wr_row_addr (
      .onehot_i(wr_row_oh),
      .data_i  (wr_addr_bits_t'(wr_addr_i)),
      .data_o  (wr_row_addr)
  );

  // ---------------------------------------------------------------------------
  // Column slot
  // ---------------------------------------------------------------------------

  logic col_other_hit;

  always_comb begin
    col_d       = '0;
    col_d.write = write_mode_i;
    if (write_mode_i) begin
      col_d.valid   = wr_col_v;
      col_d.idx[WrFfsWidth-1:0] = wr_col_idx;
      col_d.addr    = wr_col_field.addr;
      col_slot_o    = wr_col_field.slot;
      col_other_hit = |(wr_col_oh & wr_other_hit_i);
    end else begin
      col_d.valid   = rd_col_v;
      col_d.idx[RdFfsWidth-1:0] = rd_col_idx;
      col_d.addr    = rd_col_field.addr;
      col_slot_o    = rd_col_field.slot;
      col_other_hit = |(rd_col_oh & rd_other_hit_i);
    end
    col_d.ap = (page_policy_i == PAGE_CLOSED) || (page_policy_i != PAGE_OPEN && !col_other_hit);
  end

  // ---------------------------------------------------------------------------
  // Row slot
  // ---------------------------------------------------------------------------

  logic [MaxRanks-1:0] rank_forced;
  logic [MaxRanks-1:0] rank_normal;
  logic [MaxRanks-1:0] rank_low;

  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank_req
    logic clear;
    assign clear          = enable_i && rank_cmd_i[r].op != ROW_NOP && rank_ok[r];
    assign rank_forced[r] = clear && rank_level_i[r] == RANK_FORCED;
    assign rank_normal[r] = clear && rank_level_i[r] == RANK_NORMAL;
    assign rank_low[r]    = clear && rank_level_i[r] == RANK_LOW;
  end

  function automatic logic [RankWidth-1:0] first_rank(input logic [MaxRanks-1:0] req);
    logic [RankWidth-1:0] idx;
    idx = '0;
    for (int r = MaxRanks - 1; r >= 0; r--) begin
      if (req[r]) begin
        idx = RankWidth'(unsigned'(r));
      end
    end
    return idx;
  endfunction

  row_pick_t bank_row;
  logic      bank_row_old;
  row_pick_t fresh_row;

  // The enqueue stage has no row candidates of its own, so it never moves the rotation
  always_comb begin
    fresh_row          = '0;
    fresh_row.valid    = fresh_act_i && row_allowed && fresh_ok;
    fresh_row.idx      = fresh_idx_i;
    fresh_row.cmd.op   = ROW_ACT;
    fresh_row.cmd.rank = fresh_addr_i.rank;
    fresh_row.cmd.bg   = fresh_addr_i.bg;
    fresh_row.cmd.bank = fresh_addr_i.bank;
    fresh_row.cmd.row  = fresh_addr_i.row;
  end

  // The column of the row candidate is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    dram_addr_t addr;
    logic       act;
    bank_row            = '0;
    bank_row.bank_level = 1'b1;
    bank_row.from_write = write_mode_i ? wr_row_v : !rd_row_v;
    if (bank_row.from_write) begin
      bank_row.valid               = wr_row_v;
      bank_row.idx[WrFfsWidth-1:0] = wr_row_idx;
      addr                         = wr_row_addr;
      act                          = |(wr_row_oh & wr_row_act_i);
      bank_row_old                 = wr_row_old_win;
    end else begin
      bank_row.valid               = rd_row_v;
      bank_row.idx[RdFfsWidth-1:0] = rd_row_idx;
      addr                         = rd_row_addr;
      act                          = |(rd_row_oh & rd_row_act_i);
      bank_row_old                 = rd_row_old_win;
    end
    bank_row.cmd.op   = act ? ROW_ACT : ROW_PRE;
    bank_row.cmd.rank = addr.rank;
    bank_row.cmd.bg   = addr.bg;
    bank_row.cmd.bank = addr.bank;
    bank_row.cmd.row  = addr.row;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    row_d = '0;
    if (|rank_forced) begin
      row_d.valid = 1'b1;
      row_d.cmd   = rank_cmd_i[first_rank(rank_forced)];
    end else if (bank_row.valid && bank_row_old) begin
      row_d = bank_row;
    end else if (|rank_normal) begin
      row_d.valid = 1'b1;
      row_d.cmd   = rank_cmd_i[first_rank(rank_normal)];
    end else if (bank_row.valid && bank_row.from_write == write_mode_i) begin
      row_d = bank_row;
    end else if (fresh_row.valid) begin
      row_d = fresh_row;
    end else if (bank_row.valid) begin
      row_d = bank_row;
    end else if (|rank_low) begin
      row_d.valid = 1'b1;
      row_d.cmd   = rank_cmd_i[first_rank(rank_low)];
    end
  end

  // A rank-level command closes or blocks banks at DRAM clock 0, ahead of the column slot
  logic col_conflict;
  assign col_conflict = row_d.valid && ((row_is_rank_level(
      row_d.cmd.op
  ) && row_d.cmd.rank == col_d.addr.rank && (!row_is_same_bank(
      row_d.cmd.op
  ) || row_d.cmd.bank == col_d.addr.bank)) ||
      (row_d.cmd.op == ROW_PRE && {row_d.cmd.rank, row_d.cmd.bg, row_d.cmd.bank} == flat_bank(
      col_d.addr
  )));

  always_comb begin
    col_pick_o       = col_d;
    col_pick_o.valid = col_d.valid && !col_conflict;
  end

  assign row_pick_o = row_d;

  // The hazard state takes the column pick before a rank command of the same cycle can drop it,
  // which keeps that compare out of the loop. A dropped pick then only holds its bank, its
  // spacings and its entry back for two cycles.
  assign rd_picked  = {RdEntries{col_d.valid && !write_mode_i}} & rd_col_oh;
  assign wr_picked  = {WrEntries{col_d.valid && write_mode_i}} & wr_col_oh;

  // ---------------------------------------------------------------------------
  // Rotating start points
  // ---------------------------------------------------------------------------

  logic [RdEntries-1:0] rd_col_above;
  logic [RdEntries-1:0] rd_row_above;
  logic [WrEntries-1:0] wr_col_above;
  logic [WrEntries-1:0] wr_row_above;

  sf_smear #(
      .N(RdEntries)
  ) u_rd_col_above (
      .in_i   (rd_col_oh),
      .below_o(rd_col_above)
  );

  sf_smear #(
      .N(RdEntries)
  ) u_rd_row_above (
      .in_i   (rd_row_oh),
      .below_o(rd_row_above)
  );

  sf_smear #(
      .N(WrEntries)
  ) u_wr_col_above (
      .in_i   (wr_col_oh),
      .below_o(wr_col_above)
  );

  sf_smear #(
      .N(WrEntries)
  ) u_wr_row_above (
      .in_i   (wr_row_oh),
      .below_o(wr_row_above)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_col_start_q <= '0;
      rd_row_start_q <= '0;
      wr_col_start_q <= '0;
      wr_row_start_q <= '0;
    end else begin
      if (col_pick_o.valid && !write_mode_i) begin
        rd_col_start_q <= rd_col_above;
      end
      if (col_pick_o.valid && write_mode_i) begin
        wr_col_start_q <= wr_col_above;
      end
      if (row_d.valid && row_d.bank_level && !row_d.from_write) begin
        rd_row_start_q <= rd_row_above;
      end
      if (row_d.valid && row_d.bank_level && row_d.from_write) begin
        wr_row_start_q <= wr_row_above;
      end
    end
  end

  `SF_ASSERT(ColOneHot, write_mode_i ? $onehot0(wr_col_oh) : $onehot0(rd_col_oh), clk_i, rst_ni)
  `SF_COVER(RowForced, |rank_forced, clk_i, rst_ni)
  `SF_COVER(RowOverAge, bank_row.valid && bank_row_old, clk_i, rst_ni)
  `SF_COVER(RowFreshAct,
            row_d.valid && !row_d.bank_level && row_d.cmd.op == ROW_ACT && fresh_row.valid, clk_i,
            rst_ni)
  `SF_COVER(RowOtherSide, row_d.valid && row_d.bank_level && row_d.from_write != write_mode_i,
            clk_i, rst_ni)
  `SF_ASSERT_NEVER(
      OtherSidePre,
      row_d.valid && row_d.bank_level && row_d.from_write != write_mode_i && row_d.cmd.op != ROW_ACT,
      clk_i, rst_ni)
  `SF_COVER(ColDroppedForRank, col_d.valid && col_conflict, clk_i, rst_ni)

endmodule
