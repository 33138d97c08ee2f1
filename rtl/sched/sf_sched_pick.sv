// Stage 2 of the pick: one column and one row command per cycle, in two registered levels.
// Level 1 (sf_sched_level1, one per side) registers a column and a row winner per rank and bank
// group. Level 2 looks each winner's bank up in the busy masks of the last three picks, takes
// the oldest class across the 32 groups of a side with a rotating priority, and reads the
// winner's address from its entry after the choice, so no search over entries sits in the loop.
`include "sf_assert.svh"

module sf_sched_pick
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned RdEntries  = NumRdEntries,
    parameter  int unsigned WrEntries  = NumWrEntries,
    localparam int unsigned RdSelWidth = $clog2(RdEntries),
    localparam int unsigned WrSelWidth = $clog2(WrEntries)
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

    // Modes and the write batch, now and as registered at the end of this cycle
    input logic                 write_mode_i,
    input logic                 write_mode_next_i,
    input logic                 read_hold_i,
    input logic                 host_open_i,
    input logic [WrEntries-1:0] wr_open_next_i,
    input logic [WrEntries-1:0] wr_counted_next_i,

    // Read side stage 1
    input logic       [RdEntries-1:0]                rd_col_ready_i,
    input logic       [RdEntries-1:0]                rd_col_top_i,
    input logic       [RdEntries-1:0]                rd_col_over_i,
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
    input logic       [WrEntries-1:0]                wr_col_over_i,
    input logic       [WrEntries-1:0]                wr_row_ready_i,
    input logic       [WrEntries-1:0]                wr_row_top_i,
    input logic       [WrEntries-1:0]                wr_row_over_i,
    input logic       [WrEntries-1:0]                wr_row_act_i,
    input logic       [WrEntries-1:0]                wr_other_hit_i,
    input dram_addr_t [WrEntries-1:0]                wr_addr_i,
    input logic       [WrEntries-1:0][SlotWidth-1:0] wr_slot_i,

    // ACT of a host read in the enqueue stage, and a fresh row hit one cycle ahead of its entry
    input logic                          fresh_act_i,
    input dram_addr_t                    fresh_addr_i,
    input logic       [SideIdxWidth-1:0] fresh_idx_i,
    input logic                          fresh_hit_i,
    input logic       [SideIdxWidth-1:0] fresh_hit_idx_i,

    // Rank-level commands, the blocks of a forced close, and the activate window
    input phy_row_t    [    MaxRanks-1:0]      rank_cmd_i,
    input rank_level_e [    MaxRanks-1:0]      rank_level_i,
    input logic        [NumFlatBanks-1:0]      act_forced_i,
    input logic        [NumFlatBanks-1:0]      col_forced_i,
    input logic        [    MaxRanks-1:0][2:0] faw_room_i,
    input logic        [    MaxRanks-1:0][2:0] faw_room_ahead_i,

    // Power-state command or join refresh sent in this cycle
    input row_pick_t row_side_i,

    output col_pick_t                 col_pick_o,
    output logic      [SlotWidth-1:0] col_slot_o,
    output row_pick_t                 row_pick_o
);

  localparam int unsigned GroupWidth = RankBgWidth;
  localparam int unsigned Groups = NumRankBgs;

  typedef logic [Groups-1:0][$bits(col_win_t)-1:0] col_win_bits_t;
  typedef logic [Groups-1:0][$bits(row_win_t)-1:0] row_win_bits_t;

  col_pick_t                 col_d;
  row_pick_t                 row_d;

  // Each set is looked up only for the commands it serves
  /* verilator lint_off UNUSEDSIGNAL */
  busy_t                     level2;
  busy_t                     level1;
  busy_t                     direct;
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [RdEntries-1:0] rd_taken;
  logic      [WrEntries-1:0] wr_taken;

  sf_sched_hazard #(
      .RdEntries(RdEntries),
      .WrEntries(WrEntries)
  ) u_hazard (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_cfg_i    (timing_cfg_i),
      .col_i           (col_d),
      .row_i           (row_d),
      .row_side_i      (row_side_i),
      .faw_room_i      (faw_room_i),
      .faw_room_ahead_i(faw_room_ahead_i),
      .level2_o        (level2),
      .level1_o        (level1),
      .direct_o        (direct),
      .rd_taken_o      (rd_taken),
      .wr_taken_o      (wr_taken)
  );

  // ---------------------------------------------------------------------------
  // Level 1
  // ---------------------------------------------------------------------------

  col_win_t [             1:0][Groups-1:0] col_win;
  row_win_t [             1:0][Groups-1:0] row_win;
  logic     [             1:0]             col_won;
  logic     [             1:0]             row_won;
  logic     [SideIdxWidth-1:0]             col_won_idx;
  logic     [SideIdxWidth-1:0]             row_won_idx;

  sf_sched_level1 #(
      .N(RdEntries)
  ) u_rd_level1 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .col_ready_i  (rd_col_ready_i),
      .col_top_i    (rd_col_top_i),
      .col_over_i   (rd_col_over_i),
      .row_ready_i  (rd_row_ready_i),
      .row_top_i    (rd_row_top_i),
      .row_over_i   (rd_row_over_i),
      .row_act_i    (rd_row_act_i),
      .other_hit_i  (rd_other_hit_i),
      .addr_i       (rd_addr_i),
      .open_i       ('1),
      .counted_i    ('0),
      .in_mode_i    (!write_mode_next_i),
      .col_busy_i   (level1.col[0]),
      .switch_i     (level1.switch_rank[0]),
      .act_busy_i   (level1.act),
      .pre_busy_i   (level1.pre),
      .ppd_i        (level1.ppd),
      .taken_i      (rd_taken),
      .col_won_i    (col_won[0]),
      .col_won_idx_i(col_won_idx),
      .row_won_i    (row_won[0]),
      .row_won_idx_i(row_won_idx),
      .col_o        (col_win[0]),
      .row_o        (row_win[0])
  );

  sf_sched_level1 #(
      .N(WrEntries)
  ) u_wr_level1 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .col_ready_i  (wr_col_ready_i),
      .col_top_i    (wr_col_top_i),
      .col_over_i   (wr_col_over_i),
      .row_ready_i  (wr_row_ready_i),
      .row_top_i    (wr_row_top_i),
      .row_over_i   (wr_row_over_i),
      .row_act_i    (wr_row_act_i),
      .other_hit_i  (wr_other_hit_i),
      .addr_i       (wr_addr_i),
      .open_i       (wr_open_next_i),
      .counted_i    (wr_counted_next_i),
      .in_mode_i    (write_mode_next_i),
      .col_busy_i   (level1.col[1]),
      .switch_i     (level1.switch_rank[1]),
      .act_busy_i   (level1.act),
      .pre_busy_i   (level1.pre),
      .ppd_i        (level1.ppd),
      .taken_i      (wr_taken),
      .col_won_i    (col_won[1]),
      .col_won_idx_i(col_won_idx),
      .row_won_i    (row_won[1]),
      .row_won_idx_i(row_won_idx),
      .col_o        (col_win[1]),
      .row_o        (row_win[1])
  );

  // ---------------------------------------------------------------------------
  // Level 2: group winners against the level-2 masks
  // ---------------------------------------------------------------------------

  logic       allowed;
  logic [1:0] in_mode;
  logic [1:0] side_open;

  assign allowed   = enable_i && bank_enable_i;
  assign in_mode   = {write_mode_i, !write_mode_i};
  assign side_open = {1'b1, !read_hold_i};

  // Column rule of the last cycle: nothing from the rank and bank group the column slot served
  logic [Groups-1:0] col_group_q;

  logic [1:0][Groups-1:0] col_ok;
  logic [1:0][Groups-1:0] col_top;
  logic [1:0][Groups-1:0] col_wait;
  logic [1:0][Groups-1:0] row_ok;
  logic [1:0][Groups-1:0] row_pri;
  logic [1:0][Groups-1:0] row_old;

  for (genvar s = 0; s < 2; s++) begin : g_side
    for (genvar g = 0; g < Groups; g++) begin : g_group
      localparam int unsigned R = g >> BgWidth;
      logic [FlatBankWidth-1:0] col_bank;
      logic [FlatBankWidth-1:0] row_bank;
      logic                     col_held;
      logic                     col_closed;
      logic                     row_busy;
      logic                     row_closed;

      assign col_bank = {GroupWidth'(g), col_win[s][g].bank};
      assign row_bank = {GroupWidth'(g), row_win[s][g].bank};

      // A host write past the batch's count of host writes waits for the next batch
      assign col_closed = col_win[s][g].counted && !host_open_i;
      assign row_closed = row_win[s][g].counted && !host_open_i;

      assign col_held = level2.col[s][col_bank] || col_forced_i[col_bank] || col_group_q[g];
      assign col_ok[s][g] = col_win[s][g].valid && allowed && in_mode[s] && side_open[s]
                         && !col_closed && !col_held && !level2.switch_rank[s][R];
      assign col_top[s][g] = col_ok[s][g] && col_win[s][g].top;

      // A walk or over-age winner that only the rank switch holds back
      assign col_wait[s][g] = col_win[s][g].valid && allowed && in_mode[s] && side_open[s]
                           && col_win[s][g].over && !col_closed && !col_held
                           && level2.switch_rank[s][R];

      assign row_busy = row_win[s][g].act ? (level2.act[row_bank] || act_forced_i[row_bank])
                                          : (level2.pre[row_bank] || level2.ppd[R]);
      assign row_ok[s][g] = row_win[s][g].valid && allowed && side_open[s] && !row_closed
                         && (in_mode[s] || row_win[s][g].act) && !row_busy;
      assign row_pri[s][g] = row_ok[s][g] && in_mode[s] && row_win[s][g].top;
      assign row_old[s][g] = row_ok[s][g] && in_mode[s] && row_win[s][g].over;
    end
  end

  // ---------------------------------------------------------------------------
  // Column slot
  // ---------------------------------------------------------------------------

  logic     [           1:0][Groups-1:0] col_start_q;
  logic     [           1:0][Groups-1:0] row_start_q;

  logic                                  col_switch_hold;
  logic     [    Groups-1:0]             col_mode_ok;
  logic     [    Groups-1:0]             col_mode_top;
  logic     [    Groups-1:0]             col_req;
  logic                                  col_grp_valid;
  logic     [    Groups-1:0]             col_grp_hot;
  logic     [GroupWidth-1:0]             col_grp;
  /* verilator lint_off UNUSEDSIGNAL */
  col_win_t                              col_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign col_mode_ok = col_ok[write_mode_i];
  assign col_mode_top = col_top[write_mode_i];

  // When a walk step or an over-age request of the top class waits only for a rank switch,
  // lower classes, which can then only be in the rank the column slot last served, stay behind
  // for this cycle. Otherwise a stream of younger reads in one rank would keep it waiting. The
  // host age classes get no such hold, because each switch costs a column slot.
  assign col_switch_hold = |col_wait[write_mode_i];
  assign col_req = (col_switch_hold || |col_mode_top) ? col_mode_top : col_mode_ok;

  sf_ffs #(
      .N(Groups)
  ) u_col (
      .req_i       (col_req),
      .start_mask_i(col_start_q[write_mode_i]),
      .valid_o     (col_grp_valid),
      .onehot_o    (col_grp_hot),
      .idx_o       (col_grp)
  );

  sf_onehot_select #(
      .N    (Groups),
      .Width($bits(col_win_t))
  ) u_col_sel (
      .onehot_i(col_grp_hot),
      .data_i  (col_win_bits_t'(col_win[write_mode_i])),
      .data_o  (col_sel)
  );

  // Fresh row hit, after every column candidate of the read side
  dram_addr_t                     fresh_hit_addr;
  logic       [FlatBankWidth-1:0] fresh_hit_bank;
  logic                           fresh_hit_other;
  logic                           fresh_hit_ok;
  logic                           fresh_hit_take;

  assign fresh_hit_addr = rd_addr_i[fresh_hit_idx_i[RdSelWidth-1:0]];
  assign fresh_hit_bank = flat_bank(fresh_hit_addr);
  assign fresh_hit_other = rd_other_hit_i[fresh_hit_idx_i[RdSelWidth-1:0]];
  assign fresh_hit_ok    = fresh_hit_i && allowed && !write_mode_i && !read_hold_i
                        && !col_switch_hold && !direct.col[0][fresh_hit_bank]
                        && !direct.switch_rank[0][fresh_hit_addr.rank]
                        && !col_forced_i[fresh_hit_bank];
  assign fresh_hit_take = fresh_hit_ok && !col_grp_valid;

  // The choice needs only the group, the bank and the flags. The address and slot are read from
  // the entry by its index afterwards.
  logic       [SideIdxWidth-1:0] col_idx;
  logic                          col_other_hit;
  dram_addr_t                    col_entry_addr;

  assign col_idx = fresh_hit_take ? fresh_hit_idx_i : col_sel.idx;
  assign col_other_hit = fresh_hit_take ? fresh_hit_other : col_sel.other_hit;
  assign col_entry_addr = write_mode_i ? wr_addr_i[col_idx[WrSelWidth-1:0]]
                                       : rd_addr_i[col_idx[RdSelWidth-1:0]];

  always_comb begin
    col_d       = '0;
    col_d.valid = col_grp_valid || fresh_hit_take;
    col_d.write = write_mode_i;
    col_d.idx   = col_idx;
    col_d.addr  = col_entry_addr;
    if (!fresh_hit_take) begin
      {col_d.addr.rank, col_d.addr.bg} = col_grp;
      col_d.addr.bank = col_sel.bank;
    end
    col_d.ap = (page_policy_i == PAGE_CLOSED) || (page_policy_i != PAGE_OPEN && !col_other_hit);
    col_slot_o = write_mode_i ? wr_slot_i[col_idx[WrSelWidth-1:0]]
                              : rd_slot_i[col_idx[RdSelWidth-1:0]];
  end

  // ---------------------------------------------------------------------------
  // Row slot
  // ---------------------------------------------------------------------------

  logic     [1:0]                 row_grp_valid;
  logic     [1:0][    Groups-1:0] row_grp_hot;
  logic     [1:0][GroupWidth-1:0] row_grp;
  logic     [1:0]                 row_grp_old;
  row_win_t [1:0]                 row_sel;

  for (genvar s = 0; s < 2; s++) begin : g_row_side
    logic [Groups-1:0] req;
    assign req = (|row_old[s]) ? row_old[s] : (|row_pri[s]) ? row_pri[s] : row_ok[s];
    assign row_grp_old[s] = |row_old[s];

    sf_ffs #(
        .N(Groups)
    ) u_row (
        .req_i       (req),
        .start_mask_i(row_start_q[s]),
        .valid_o     (row_grp_valid[s]),
        .onehot_o    (row_grp_hot[s]),
        .idx_o       (row_grp[s])
    );

    sf_onehot_select #(
        .N    (Groups),
        .Width($bits(row_win_t))
    ) u_row_sel (
        .onehot_i(row_grp_hot[s]),
        .data_i  (row_win_bits_t'(row_win[s])),
        .data_o  (row_sel[s])
    );
  end

  logic [MaxRanks-1:0] rank_ok;
  logic [MaxRanks-1:0] rank_forced;
  logic [MaxRanks-1:0] rank_normal;
  logic [MaxRanks-1:0] rank_low;

  // A rank-level command waits for every unseen command to its rank, or to its bank index
  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank_req
    logic sb;
    logic pre;
    logic clear;
    assign sb = row_is_same_bank(rank_cmd_i[r].op);
    assign pre = rank_cmd_i[r].op inside {ROW_PRESB, ROW_PREAB};
    assign rank_ok[r] = !(direct.level[r] || (sb ? direct.index[r][rank_cmd_i[r].bank]
                                                 : direct.any[r]) || (pre && direct.ppd[r]));
    assign clear = enable_i && rank_cmd_i[r].op != ROW_NOP && rank_ok[r];
    assign rank_forced[r] = clear && rank_level_i[r] == RANK_FORCED;
    assign rank_normal[r] = clear && rank_level_i[r] == RANK_NORMAL;
    assign rank_low[r] = clear && rank_level_i[r] == RANK_LOW;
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

  // The enqueue stage has no row candidates of its own, so it never moves a rotation
  row_pick_t                     fresh_row;
  logic      [FlatBankWidth-1:0] fresh_bank;

  assign fresh_bank = flat_bank(fresh_addr_i);

  always_comb begin
    fresh_row = '0;
    fresh_row.valid    = fresh_act_i && allowed && !direct.act[fresh_bank]
                      && !act_forced_i[fresh_bank];
    fresh_row.idx = fresh_idx_i;
    fresh_row.cmd.op = ROW_ACT;
    fresh_row.cmd.rank = fresh_addr_i.rank;
    fresh_row.cmd.bg = fresh_addr_i.bg;
    fresh_row.cmd.bank = fresh_addr_i.bank;
    fresh_row.cmd.row = fresh_addr_i.row;
  end

  // The side in mode gives the row command when it has one, else the other side an ACT
  row_pick_t                     bank_row;
  logic                          bank_row_old;
  logic                          row_side;
  logic       [SideIdxWidth-1:0] row_idx;
  dram_addr_t                    row_entry_addr;

  assign row_side = write_mode_i ? row_grp_valid[1] : !row_grp_valid[0];
  assign row_idx = row_sel[row_side].idx;
  assign row_entry_addr = row_side ? wr_addr_i[row_idx[WrSelWidth-1:0]]
                                   : rd_addr_i[row_idx[RdSelWidth-1:0]];

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    bank_row                             = '0;
    bank_row.valid                       = row_grp_valid[row_side];
    bank_row.bank_level                  = 1'b1;
    bank_row.from_write                  = row_side;
    bank_row.idx                         = row_idx;
    bank_row.cmd.op                      = row_sel[row_side].act ? ROW_ACT : ROW_PRE;
    {bank_row.cmd.rank, bank_row.cmd.bg} = row_grp[row_side];
    bank_row.cmd.bank                    = row_sel[row_side].bank;
    bank_row.cmd.row                     = row_entry_addr.row;
    bank_row_old                         = row_grp_old[row_side];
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

  // ---------------------------------------------------------------------------
  // Drops after the choice
  // ---------------------------------------------------------------------------

  // A rank-level command closes or blocks banks at DRAM clock 0, ahead of the column slot, and
  // a PRE to the column command's bank closes it. The second case can only meet a fresh row hit,
  // whose entry level 1 has not seen yet. The masks, the entry and the group still take the
  // column pick as chosen, which keeps this compare out of the loop.
  logic col_conflict;
  assign col_conflict = row_d.valid && ((row_is_rank_level(
      row_d.cmd.op
  ) && row_d.cmd.rank == col_d.addr.rank && (!row_is_same_bank(
      row_d.cmd.op
  ) || row_d.cmd.bank == col_d.addr.bank)) ||
      (row_d.cmd.op inside {ROW_ACT, ROW_PRE} &&
       {row_d.cmd.rank, row_d.cmd.bg, row_d.cmd.bank} == flat_bank(
      col_d.addr
  )));

  always_comb begin
    col_pick_o       = col_d;
    col_pick_o.valid = col_d.valid && !col_conflict;
  end

  assign row_pick_o = row_d;

  // ---------------------------------------------------------------------------
  // Rotations and the column group
  // ---------------------------------------------------------------------------

  assign col_won = {2{col_grp_valid && !fresh_hit_take}} & in_mode;
  assign col_won_idx = col_sel.idx;
  assign row_won = {row_d.bank_level && row_d.from_write, row_d.bank_level && !row_d.from_write};
  assign row_won_idx = row_d.idx;

  logic [Groups-1:0] col_grp_above;
  logic [Groups-1:0] row_grp_above;

  sf_smear #(
      .N(Groups)
  ) u_col_above (
      .in_i   (col_grp_hot),
      .below_o(col_grp_above)
  );

  sf_smear #(
      .N(Groups)
  ) u_row_above (
      .in_i   (row_grp_hot[row_side]),
      .below_o(row_grp_above)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_start_q <= '0;
      row_start_q <= '0;
      col_group_q <= '0;
    end else begin
      if (col_grp_valid) begin
        col_start_q[write_mode_i] <= col_grp_above;
      end
      if (row_d.bank_level) begin
        row_start_q[row_d.from_write] <= row_grp_above;
      end
      col_group_q <= '0;
      if (col_d.valid) begin
        col_group_q[{col_d.addr.rank, col_d.addr.bg}] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Entries of the last three column picks, which stage 1 has not seen issued yet
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [SideIdxWidth-1:0] idx;
  } col_entry_t;

  col_entry_t [2:0] col_hist_q;
  col_entry_t       col_now;

  assign col_now = '{valid: col_pick_o.valid, write: col_pick_o.write, idx: col_pick_o.idx};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_hist_q <= '0;
    end else begin
      col_hist_q[0] <= col_now;
      col_hist_q[1] <= col_hist_q[0];
      col_hist_q[2] <= col_hist_q[1];
    end
  end

  logic col_repeat;
  always_comb begin
    col_repeat = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      col_repeat |= col_now.valid && col_hist_q[i].valid && col_hist_q[i].write == col_now.write
                 && col_hist_q[i].idx == col_now.idx;
    end
  end

  logic col_row_bank;
  assign col_row_bank = col_pick_o.valid && row_pick_o.valid
                     && row_pick_o.cmd.op inside {ROW_ACT, ROW_PRE}
                     && {row_pick_o.cmd.rank, row_pick_o.cmd.bg, row_pick_o.cmd.bank}
                        == flat_bank(
      col_pick_o.addr
  );

  `SF_ASSERT_NEVER(ColEntryTwice, col_repeat, clk_i, rst_ni)
  `SF_ASSERT_NEVER(ColRowSameBank, col_row_bank, clk_i, rst_ni)
  `SF_ASSERT(ColGroupMatchesEntry, !col_d.valid || flat_bank(col_d.addr) == flat_bank(
             col_entry_addr), clk_i, rst_ni)
  `SF_ASSERT(
      RowGroupMatchesEntry,
      !bank_row.valid || {bank_row.cmd.rank, bank_row.cmd.bg, bank_row.cmd.bank} == flat_bank(
      row_entry_addr), clk_i, rst_ni)
  `SF_ASSERT(ColGroupOneHot, $onehot0(col_grp_hot), clk_i, rst_ni)
  `SF_COVER(RowForced, |rank_forced, clk_i, rst_ni)
  `SF_COVER(RowOverAge, bank_row.valid && bank_row_old, clk_i, rst_ni)
  `SF_COVER(RowFreshAct,
            row_d.valid && !row_d.bank_level && row_d.cmd.op == ROW_ACT && fresh_row.valid, clk_i,
            rst_ni)
  `SF_COVER(ColFreshHit, fresh_hit_take && col_pick_o.valid, clk_i, rst_ni)
  `SF_COVER(ColFreshHitDropped, fresh_hit_take && col_conflict, clk_i, rst_ni)
  `SF_COVER(ColSwitchHold, col_switch_hold, clk_i, rst_ni)
  `SF_COVER(RowOtherSide, row_d.valid && row_d.bank_level && row_d.from_write != write_mode_i,
            clk_i, rst_ni)
  `SF_ASSERT_NEVER(
      OtherSidePre,
      row_d.valid && row_d.bank_level && row_d.from_write != write_mode_i && row_d.cmd.op != ROW_ACT,
      clk_i, rst_ni)
  `SF_COVER(ColDroppedForRank, col_d.valid && col_conflict, clk_i, rst_ni)

endmodule
