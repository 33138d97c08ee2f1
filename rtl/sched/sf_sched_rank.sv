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

  typedef enum logic [2:0] {
    TGT_NONE  = 3'd0,
    TGT_REF   = 3'd1,
    TGT_RFM   = 3'd2,
    TGT_SR    = 3'd3,
    TGT_CLOSE = 3'd4
  } target_e;

  // One piece of rank work and the banks it covers
  typedef struct packed {
    logic                 valid;
    target_e              target;
    logic                 same_bank;
    logic [BankWidth-1:0] bank;
  } work_t;

  localparam int unsigned NumWork = 4;

  localparam int unsigned IdleWidth = 12;

  logic [MaxRanks-1:0]                in_pd_q;
  logic [MaxRanks-1:0]                in_sr_q;
  logic [MaxRanks-1:0][IdleWidth-1:0] idle_q;
  logic [         2:0]                num_ranks;

  assign num_ranks = 3'd1 << (32'(pop_cfg_i.two_dimms) + 32'(pop_cfg_i.two_ranks));

  phy_row_t    [MaxRanks-1:0]               cmd_d;
  phy_row_t    [MaxRanks-1:0]               power_d;
  phy_row_t                                 power_cmd_d;
  rank_level_e [MaxRanks-1:0]               level_d;
  logic        [MaxRanks-1:0]               blk_act_rank_d;
  logic        [MaxRanks-1:0][MaxBanks-1:0] blk_act_sb_d;
  logic        [MaxRanks-1:0]               blk_cas_rank_d;
  logic        [MaxRanks-1:0][MaxBanks-1:0] blk_cas_sb_d;

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned r = 0; r < MaxRanks; r++) begin
      refresh_req_t               req;
      work_t        [NumWork-1:0] work;
      work_t                      rfm_item;
      work_t                      ref_item;
      logic                       forced;
      rank_level_e                level;
      logic                       busy;
      logic                       wake;
      logic                       present;
      logic                       sr_want;
      logic                       taken;
      logic                       pending;

      req = refresh_req_i[r];
      busy = rank_busy_i[r];
      present = r < 32'(num_ranks);
      // Entries wait for ENABLE. Exits do not, so a rank can still drain after ENABLE is cleared.
      sr_want = enable_i && sched_cfg_i.sr_req[r];
      wake    = busy || req.ref_due || req.ref_urgent || req.rfm_due || req.rfm_urgent
             || sr_want || (quiesce_i && !all_closed_i[r]);

      cmd_d[r] = '0;
      cmd_d[r].op = ROW_NOP;
      cmd_d[r].rank = RankWidth'(r);
      power_d[r] = cmd_d[r];
      level_d[r] = RANK_NONE;
      blk_act_rank_d[r] = 1'b0;
      blk_act_sb_d[r] = '0;
      blk_cas_rank_d[r] = 1'b0;
      blk_cas_sb_d[r] = '0;
      taken = 1'b0;

      // Forced work, most urgent first
      rfm_item = '{valid: 1'b1, target: TGT_RFM, same_bank: req.rfm_same_bank, bank: req.rfm_bank};
      ref_item = '{valid: 1'b1, target: TGT_REF, same_bank: req.ref_same_bank, bank: req.ref_bank};
      work[0] = rfm_item;
      work[0].valid = req.rfm_urgent;
      work[1] = ref_item;
      work[1].valid = req.ref_urgent;
      work[2] = '{valid: sr_want, target: TGT_SR, same_bank: 1'b0, bank: '0};
      work[3] = '{valid: quiesce_i, target: TGT_CLOSE, same_bank: 1'b0, bank: '0};
      forced = work[0].valid || work[1].valid || work[2].valid || work[3].valid;
      level = forced ? RANK_FORCED : RANK_NONE;

      // Otherwise one refresh or RFM that is due
      if (!forced) begin
        if (req.rfm_due) begin
          work[0] = rfm_item;
          level   = RANK_NORMAL;
        end else if (req.ref_due || (req.ref_pullin && !busy)) begin
          work[0] = ref_item;
          level   = req.ref_due ? RANK_NORMAL : RANK_LOW;
        end
      end

      pending = 1'b0;
      for (int unsigned w = 0; w < NumWork; w++) pending |= work[w].valid;

      // Every forced item blocks the banks it covers, also while the rank is asleep, so the
      // blocks are in place in the cycle the rank wakes
      for (int unsigned w = 0; w < NumWork; w++) begin
        if (present && forced && work[w].valid) begin
          if (work[w].same_bank) begin
            blk_act_sb_d[r][work[w].bank] = 1'b1;
            blk_cas_sb_d[r][work[w].bank] = 1'b1;
          end else begin
            blk_act_rank_d[r] = 1'b1;
            blk_cas_rank_d[r] = 1'b1;
          end
        end
      end

      if (!present) begin
        // Nothing is sent to a rank that is not populated
      end else if (in_sr_q[r]) begin
        if (!sched_cfg_i.sr_req[r] && exit_ok_i[r] && any_ok_i[r]) begin
          power_d[r].op = ROW_SRX;
        end
      end else if (in_pd_q[r]) begin
        if (wake && exit_ok_i[r] && any_ok_i[r]) begin
          power_d[r].op = ROW_PDX;
        end
      end else if (pending) begin
        // The rank command goes to the first item that has one this cycle, so the close of a
        // later item is not held up while an earlier one waits for its timing
        for (int unsigned w = 0; w < NumWork; w++) begin
          if (work[w].valid && !taken && work[w].same_bank) begin
            if (sb_closed_i[r][work[w].bank]) begin
              if (sb_act_ok_i[r][work[w].bank] && any_ok_i[r] && ref_ok_i[r]) begin
                cmd_d[r].op   = (work[w].target == TGT_RFM) ? ROW_RFMSB : ROW_REFSB;
                cmd_d[r].bank = work[w].bank;
                taken         = 1'b1;
              end
            end else if ((forced || !busy) && sb_pre_ok_i[r][work[w].bank]) begin
              cmd_d[r].op   = ROW_PRESB;
              cmd_d[r].bank = work[w].bank;
              taken         = 1'b1;
            end
          end else if (work[w].valid && !taken) begin
            if (all_closed_i[r]) begin
              if (all_act_ok_i[r] && any_ok_i[r] && ref_ok_i[r]) begin
                if (work[w].target == TGT_SR) begin
                  power_d[r].op = ROW_SRE;
                  taken         = 1'b1;
                end else if (work[w].target != TGT_CLOSE) begin
                  cmd_d[r].op = (work[w].target == TGT_RFM) ? ROW_RFMAB : ROW_REFAB;
                  taken       = 1'b1;
                end
              end
            end else if ((forced || !busy) && preab_ok_i[r]) begin
              cmd_d[r].op = ROW_PREAB;
              taken       = 1'b1;
            end
          end
        end
        if (cmd_d[r].op != ROW_NOP) begin
          level_d[r] = level;
        end
      end else if (enable_i && sched_cfg_i.pd_idle != '0 && idle_q[r] >= sched_cfg_i.pd_idle && !busy
                   && any_ok_i[r]) begin
        // Precharge power-down, so a retry never has to close a rank that is asleep
        if (all_closed_i[r]) begin
          power_d[r].op = ROW_PDE;
        end else if (preab_ok_i[r]) begin
          cmd_d[r].op = ROW_PREAB;
          level_d[r]  = RANK_LOW;
        end
      end
    end

    // First rank with a power-state command
    power_cmd_d = power_d[0];
    for (int r = MaxRanks - 1; r >= 0; r--) begin
      if (power_d[r].op != ROW_NOP) begin
        power_cmd_d = power_d[r];
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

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
      blk_act_rank_o <= blk_act_rank_d;
      blk_act_sb_o   <= blk_act_sb_d;
      blk_cas_rank_o <= blk_cas_rank_d;
      blk_cas_sb_o   <= blk_cas_sb_d;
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
