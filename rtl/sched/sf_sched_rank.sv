// Rank controller of one group: refresh and RFM service, power-down, self-refresh and the
// bank closing for a quiesce. Each rank offers at most one rank-level row command per cycle
// with a priority level, and blocks ACTs or column commands to the banks it has to close.
// Power-state commands don't go through the pick. We offer the first one to the issue stage's
// power gate, which sends it into the row pipeline between two quiet windows. Commands and
// blocks are registered, so they match the stage-1 view of the bank state.
`include "sf_assert.svh"

module sf_sched_rank
  import sf_pkg::*;
  import sf_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the rank count, the power settings and the refresh fields of each rank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pop_cfg_t                    pop_cfg_i,
    input sched_cfg_t                  sched_cfg_i,
    input refresh_req_t [MaxRanks-1:0] refresh_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        enable_i,
    input logic                        quiesce_i,
    input logic         [MaxRanks-1:0] rank_busy_i,

    // Bank summaries
    input logic [MaxRanks-1:0]               all_closed_i,
    input logic [MaxRanks-1:0]               all_act_ok_i,
    input logic [MaxRanks-1:0]               preab_ok_i,
    input logic [MaxRanks-1:0][MaxBanks-1:0] sb_closed_i,
    input logic [MaxRanks-1:0][MaxBanks-1:0] sb_act_ok_i,
    input logic [MaxRanks-1:0][MaxBanks-1:0] sb_pre_ok_i,
    input logic [MaxRanks-1:0]               any_ok_i,
    input logic [MaxRanks-1:0]               ref_ok_i,
    input logic [MaxRanks-1:0]               exit_ok_i,

    // Registered picks, of which the rank and the operation are used
    /* verilator lint_off UNUSEDSIGNAL */
    input col_pick_t col_pick_i,
    input row_pick_t row_pick_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rank-level commands
    output phy_row_t    [MaxRanks-1:0] rank_cmd_o,
    output rank_level_e [MaxRanks-1:0] rank_level_o,
    output phy_row_t                   power_cmd_o,

    // Blocks and power state
    output logic [MaxRanks-1:0]               blk_act_rank_o,
    output logic [MaxRanks-1:0][MaxBanks-1:0] blk_act_sb_o,
    output logic [MaxRanks-1:0]               blk_cas_rank_o,
    output logic [MaxRanks-1:0][MaxBanks-1:0] blk_cas_sb_o,
    output logic [MaxRanks-1:0]               rank_active_o,
    output logic [MaxRanks-1:0]               self_refresh_o
);

  // Work items of a rank, most urgent first. The RFM and REF items are urgent, or when no item is
  // forced they hold the one RFM or refresh that is due.
  localparam int unsigned NumWork = 4;
  localparam int unsigned WorkRfm = 0;
  localparam int unsigned WorkRef = 1;
  localparam int unsigned WorkSr = 2;
  localparam int unsigned WorkClose = 3;

  // The two refresh items, which may cover one bank index
  localparam int unsigned NumRefWork = 2;

  localparam int unsigned IdleWidth = 12;

  // Command of one work item as the pick sees it
  typedef struct packed {
    row_op_e              op;
    logic [BankWidth-1:0] bank;
  } item_cmd_t;

  typedef logic [NumWork-1:0][$bits(item_cmd_t)-1:0] item_cmd_bits_t;

  logic [MaxRanks-1:0]                in_pd_q;
  logic [MaxRanks-1:0]                in_sr_q;
  logic [MaxRanks-1:0][IdleWidth-1:0] idle_q;
  logic [         2:0]                num_ranks;

  assign num_ranks = 3'd1 << (32'(pop_cfg_i.two_dimms) + 32'(pop_cfg_i.two_ranks));

  phy_row_t    [MaxRanks-1:0]                      cmd_d;
  logic        [MaxRanks-1:0][$bits(row_op_e)-1:0] power_op;
  logic        [MaxRanks-1:0]                      power_valid;
  phy_row_t                                        power_cmd_d;
  rank_level_e [MaxRanks-1:0]                      level_d;
  logic        [MaxRanks-1:0]                      blk_rank_d;
  logic        [MaxRanks-1:0][       MaxBanks-1:0] blk_sb_d;

  // Every item's readiness is decided at once from the bank summaries, and the rank command goes
  // to the first item that has one ready, so the close of a later item is not held up while an
  // earlier one waits for its timing
  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank
    // The hot-row ACT blocks of the demand go to the banks, not here
    /* verilator lint_off UNUSEDSIGNAL */
    refresh_req_t                                 req;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                         present;
    logic                                         busy;
    logic                                         sr_want;
    logic                                         wake;
    logic                                         forced;
    rank_level_e                                  level;
    logic         [   NumWork-1:0]                valid;
    logic         [NumRefWork-1:0]                same_bank;
    logic         [NumRefWork-1:0][BankWidth-1:0] bank;
    logic         [NumRefWork-1:0]                bank_closed;
    logic         [NumRefWork-1:0]                bank_ready;
    logic                                         refresh_ok;
    logic                                         all_bank_ready;
    logic         [   NumWork-1:0]                ready;
    item_cmd_t    [   NumWork-1:0]                item_cmd;
    logic         [   NumWork-1:0]                hit;
    logic         [   NumWork-1:0]                hit_below;
    logic         [   NumWork-1:0]                first;
    item_cmd_t                                    first_cmd;
    logic                                         enter_sr;
    logic                                         cmd_ready;
    logic                                         awake;
    logic                                         do_work;
    logic                                         idle_pd;
    logic                                         idle_pre;

    assign req = refresh_req_i[r];
    assign present = r < 32'(num_ranks);
    assign busy = rank_busy_i[r];
    // Entries wait for ENABLE. Exits do not, so a rank can still drain after ENABLE is cleared.
    assign sr_want = enable_i && sched_cfg_i.sr_req[r];
    assign wake    = busy || req.ref_due || req.ref_urgent || req.rfm_due || req.rfm_urgent
                  || sr_want || (quiesce_i && !all_closed_i[r]);

    // Forced work, and otherwise one refresh or RFM that is due
    assign forced = req.rfm_urgent || req.ref_urgent || sr_want || quiesce_i;
    assign valid[WorkRfm] = req.rfm_urgent || (!forced && req.rfm_due);
    assign valid[WorkRef] = req.ref_urgent
                         || (!forced && !req.rfm_due && (req.ref_due || (req.ref_pullin && !busy)));
    assign valid[WorkSr] = sr_want;
    assign valid[WorkClose] = quiesce_i;
    assign level = forced ? RANK_FORCED : (req.rfm_due || req.ref_due) ? RANK_NORMAL : RANK_LOW;

    assign same_bank[WorkRfm] = req.rfm_same_bank;
    assign bank[WorkRfm] = req.rfm_bank;
    assign same_bank[WorkRef] = req.ref_same_bank;
    assign bank[WorkRef] = req.ref_bank;

    // Readiness of each item. An item that is only due closes banks only while the rank has no
    // other work.
    assign refresh_ok = any_ok_i[r] && ref_ok_i[r];
    assign all_bank_ready = all_closed_i[r] ? all_act_ok_i[r] && refresh_ok
                                            : (forced || !busy) && preab_ok_i[r];
    for (genvar w = 0; w < NumRefWork; w++) begin : g_ref_work
      assign bank_closed[w] = sb_closed_i[r][bank[w]];
      assign bank_ready[w] = bank_closed[w] ? sb_act_ok_i[r][bank[w]] && refresh_ok
                                            : (forced || !busy) && sb_pre_ok_i[r][bank[w]];
      assign ready[w] = same_bank[w] ? bank_ready[w] : all_bank_ready;
      always_comb begin
        item_cmd[w].bank = same_bank[w] ? bank[w] : '0;
        if (same_bank[w] && bank_closed[w]) begin
          item_cmd[w].op = (w == WorkRfm) ? ROW_RFMSB : ROW_REFSB;
        end else if (same_bank[w]) begin
          item_cmd[w].op = ROW_PRESB;
        end else if (all_closed_i[r]) begin
          item_cmd[w].op = (w == WorkRfm) ? ROW_RFMAB : ROW_REFAB;
        end else begin
          item_cmd[w].op = ROW_PREAB;
        end
      end
    end
    // Self-refresh entry is a power-state command, and a quiesce only closes the banks
    assign ready[WorkSr] = all_bank_ready;
    assign item_cmd[WorkSr] = '{op: all_closed_i[r] ? ROW_NOP : ROW_PREAB, bank: '0};
    assign ready[WorkClose] = !all_closed_i[r] && preab_ok_i[r];
    assign item_cmd[WorkClose] = '{op: ROW_PREAB, bank: '0};

    assign hit = valid & ready;

    sf_smear #(
        .N(NumWork)
    ) u_hit_below (
        .in_i   (hit),
        .below_o(hit_below)
    );

    assign first = hit & ~hit_below;

    sf_onehot_select #(
        .N    (NumWork),
        .Width($bits(item_cmd_t))
    ) u_first_cmd (
        .onehot_i(first),
        .data_i  (item_cmd_bits_t'(item_cmd)),
        .data_o  (first_cmd)
    );

    // The self-refresh item has a rank command only while it closes the banks
    assign enter_sr = first[WorkSr] && all_closed_i[r];
    assign cmd_ready = hit[WorkRfm] || hit[WorkRef] || (hit[WorkSr] && !all_closed_i[r])
                    || hit[WorkClose];

    // Nothing is sent to a rank that is not populated. A rank in power-down or self-refresh only
    // exits, and an awake rank with no work enters precharge power-down after its idle time, so
    // a retry never has to close a rank that is asleep.
    assign awake = present && !in_sr_q[r] && !in_pd_q[r];
    assign do_work = awake && |valid;
    assign idle_pd  = awake && !(|valid) && enable_i && sched_cfg_i.pd_idle != '0
                   && idle_q[r] >= sched_cfg_i.pd_idle && !busy && any_ok_i[r];
    assign idle_pre = idle_pd && !all_closed_i[r] && preab_ok_i[r];

    always_comb begin
      cmd_d[r] = '0;
      cmd_d[r].rank = RankWidth'(r);
      level_d[r] = RANK_NONE;
      if (do_work) begin
        cmd_d[r].op   = first_cmd.op;
        cmd_d[r].bank = first_cmd.bank;
        if (cmd_ready) begin
          level_d[r] = level;
        end
      end else if (idle_pre) begin
        cmd_d[r].op = ROW_PREAB;
        level_d[r]  = RANK_LOW;
      end
    end

    always_comb begin
      power_valid[r] = 1'b1;
      if (present && in_sr_q[r] && !sched_cfg_i.sr_req[r] && exit_ok_i[r] && any_ok_i[r]) begin
        power_op[r] = ROW_SRX;
      end else if (present && !in_sr_q[r] && in_pd_q[r] && wake && exit_ok_i[r] && any_ok_i[r])
      begin
        power_op[r] = ROW_PDX;
      end else if (do_work && enter_sr) begin
        power_op[r] = ROW_SRE;
      end else if (idle_pd && all_closed_i[r]) begin
        power_op[r] = ROW_PDE;
      end else begin
        power_op[r]    = ROW_NOP;
        power_valid[r] = 1'b0;
      end
    end

    // Every forced item blocks the banks it covers, also while the rank is asleep, so the
    // blocks are in place in the cycle the rank wakes
    assign blk_rank_d[r] = present && ((req.rfm_urgent && !req.rfm_same_bank)
                                    || (req.ref_urgent && !req.ref_same_bank) || sr_want
                                    || quiesce_i);
    for (genvar k = 0; k < MaxBanks; k++) begin : g_bank
      localparam logic [BankWidth-1:0] Bank = BankWidth'(k);
      assign blk_sb_d[r][k] = present
          && ((req.rfm_urgent && req.rfm_same_bank && req.rfm_bank == Bank)
              || (req.ref_urgent && req.ref_same_bank && req.ref_bank == Bank));
    end
  end

  // First rank with a power-state command
  logic [MaxRanks-1:0] power_below;
  logic [MaxRanks-1:0] power_first;
  logic [RankWidth-1:0] power_rank;
  logic [$bits(row_op_e)-1:0] power_first_op;

  sf_smear #(
      .N(MaxRanks)
  ) u_power_below (
      .in_i   (power_valid),
      .below_o(power_below)
  );

  assign power_first = power_valid & ~power_below;

  sf_onehot_enc #(
      .N       (MaxRanks),
      .IdxWidth(RankWidth)
  ) u_power_rank (
      .onehot_i(power_first),
      .idx_o   (power_rank)
  );

  sf_onehot_select #(
      .N    (MaxRanks),
      .Width($bits(row_op_e))
  ) u_power_op (
      .onehot_i(power_first),
      .data_i  (power_op),
      .data_o  (power_first_op)
  );

  always_comb begin
    power_cmd_d      = '0;
    power_cmd_d.op   = row_op_e'(power_first_op);
    power_cmd_d.rank = power_rank;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_cmd_o  <= '0;
      power_cmd_o <= '0;
      for (int unsigned r = 0; r < MaxRanks; r++) begin
        rank_level_o[r] <= RANK_NONE;
      end
      blk_act_rank_o <= '0;
      blk_act_sb_o   <= '0;
      blk_cas_rank_o <= '0;
      blk_cas_sb_o   <= '0;
    end else begin
      rank_cmd_o     <= cmd_d;
      power_cmd_o    <= power_cmd_d;
      rank_level_o   <= level_d;
      blk_act_rank_o <= blk_rank_d;
      blk_act_sb_o   <= blk_sb_d;
      blk_cas_rank_o <= blk_rank_d;
      blk_cas_sb_o   <= blk_sb_d;
    end
  end

  // Power state and idle timers
  logic [MaxRanks-1:0]                in_pd_d;
  logic [MaxRanks-1:0]                in_sr_d;
  logic [MaxRanks-1:0][IdleWidth-1:0] idle_d;

  always_comb begin
    in_pd_d = in_pd_q;
    in_sr_d = in_sr_q;
    for (int unsigned r = 0; r < MaxRanks; r++) begin
      logic row_here;
      logic touched;
      row_here = row_pick_i.valid && row_pick_i.cmd.rank == RankWidth'(r);
      touched  = row_here || (col_pick_i.valid && col_pick_i.addr.rank == RankWidth'(r));
      if (row_here && row_pick_i.cmd.op inside {ROW_PDE, ROW_PDX}) begin
        in_pd_d[r] = row_pick_i.cmd.op == ROW_PDE;
      end
      if (row_here && row_pick_i.cmd.op inside {ROW_SRE, ROW_SRX}) begin
        in_sr_d[r] = row_pick_i.cmd.op == ROW_SRE;
      end
      if (!enable_i || touched || rank_busy_i[r]) begin
        idle_d[r] = '0;
      end else if (idle_q[r] != '1) begin
        idle_d[r] = idle_q[r] + 1'b1;
      end else begin
        idle_d[r] = idle_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pd_q <= '0;
      in_sr_q <= '0;
      idle_q  <= '0;
    end else begin
      in_pd_q <= in_pd_d;
      in_sr_q <= in_sr_d;
      idle_q  <= idle_d;
    end
  end

  assign rank_active_o  = ~in_pd_q & ~in_sr_q;
  assign self_refresh_o = in_sr_q;

  // No new ACT to a bank index that an urgent REF or RFM of its rank covers. The block takes a
  // cycle to register and the pick another, so an ACT picked before that may still go.
`ifndef SYNTHESIS
  logic [MaxRanks-1:0][MaxBanks-1:0] urgent_cover;
  logic [MaxRanks-1:0][MaxBanks-1:0] urgent_cover_q;
  logic [MaxRanks-1:0][MaxBanks-1:0] urgent_cover_qq;

  always_comb begin
    urgent_cover = '0;
    for (int unsigned r = 0; r < MaxRanks; r++) begin
      for (int unsigned k = 0; k < MaxBanks; k++) begin
        if (refresh_req_i[r].rfm_urgent && (!refresh_req_i[r].rfm_same_bank
                                            || refresh_req_i[r].rfm_bank == BankWidth'(k))) begin
          urgent_cover[r][k] = 1'b1;
        end
        if (refresh_req_i[r].ref_urgent && (!refresh_req_i[r].ref_same_bank
                                            || refresh_req_i[r].ref_bank == BankWidth'(k))) begin
          urgent_cover[r][k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_cover_q  <= '0;
      urgent_cover_qq <= '0;
    end else begin
      urgent_cover_q  <= urgent_cover;
      urgent_cover_qq <= urgent_cover_q;
    end
  end

  `SF_ASSERT_NEVER(
      ActToUrgentBank,
      row_pick_i.valid && row_pick_i.cmd.op == ROW_ACT && urgent_cover_q[row_pick_i.cmd.rank][row_pick_i.cmd.bank] && urgent_cover_qq[row_pick_i.cmd.rank][row_pick_i.cmd.bank],
      clk_i, rst_ni)
`endif

  `SF_ASSERT_NEVER(PowerStateBoth, |(in_pd_q & in_sr_q), clk_i, rst_ni)
  for (genvar r = 0; r < MaxRanks; r++) begin : g_power_assert
    `SF_ASSERT_NEVER(PowerCmdPicked, rank_cmd_o[r].op inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX},
                     clk_i, rst_ni)
  end
  `SF_COVER(SelfRefreshEntered, |in_sr_q, clk_i, rst_ni)
  `SF_COVER(PowerDownEntered, |in_pd_q, clk_i, rst_ni)
  `SF_COVER(
      RefreshBesideUrgentRfm,
      refresh_req_i[0].ref_urgent && refresh_req_i[0].rfm_urgent && refresh_req_i[0].ref_same_bank && refresh_req_i[0].rfm_same_bank && refresh_req_i[0].ref_bank != refresh_req_i[0].rfm_bank,
      clk_i, rst_ni)

endmodule
