// Core register file of the APB block.
// Plain RW registers live in one table of words with per-word write masks and
// reset values, and the configuration structs are cut out of it by field. The
// timing registers come as a read-only active set and a writable shadow set;
// a commit or a rebuild join quiesces both groups before the shadow is copied.
`include "sf_assert.svh"

module sf_csr_regs
  import sf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access, one cycle; response in the next cycle
    input  logic        req_valid_i,
    input  logic        req_write_i,
    input  logic [ 9:0] req_word_i,
    input  logic [31:0] req_wdata_i,
    input  logic [ 3:0] req_strb_i,
    output logic [31:0] rsp_rdata_o,
    output logic        rsp_error_o,

    // Configuration
    output host_cfg_t    host_cfg_o,
    output pop_cfg_t     pop_cfg_o,
    output map_cfg_t     map_cfg_o,
    output timing_cfg_t  timing_cfg_o,
    output sched_cfg_t   sched_cfg_o,
    output refresh_cfg_t refresh_cfg_o,
    output phy_cfg_t     phy_cfg_o,
    output ras_cfg_t     ras_cfg_o,
    output rebuild_cfg_t rebuild_cfg_o,

    // Status
    input rebuild_status_t                 rebuild_status_i,
    input logic            [NumGroups-1:0] group_idle_i,

    // Quiesce
    output logic                 quiesce_req_o,
    input  logic [NumGroups-1:0] quiesce_ack_i,
    input  logic                 join_req_i,
    output logic                 join_ack_o
);

  // Word addresses
  localparam logic [9:0] WordCtrl = 10'h000;
  localparam logic [9:0] WordStatus = 10'h001;
  localparam logic [9:0] WordId = 10'h002;
  localparam logic [9:0] WordMrrG0Lo = 10'h1c4;
  localparam logic [9:0] WordMrrG0Hi = 10'h1c5;
  localparam logic [9:0] WordMrrG1Lo = 10'h1c6;
  localparam logic [9:0] WordMrrG1Hi = 10'h1c7;
  localparam logic [9:0] WordWalkPos0 = 10'h1c8;
  localparam logic [9:0] WordWalkPos1 = 10'h1c9;
  localparam logic [4:0] TimingBlock = 5'h02;
  localparam logic [4:0] ShadowBlock = 5'h04;
  localparam logic [31:0] IdValue = 32'h5f52_0100;

  // CTRL bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlInitStart = 1;
  localparam int unsigned CtrlCommit = 2;
  localparam int unsigned CtrlRebuildStart = 3;

  // Plain RW registers
  localparam int unsigned NumRw = 34;
  localparam int unsigned RegPop = 0;
  localparam int unsigned RegMapSel = 1;
  localparam int unsigned RegBgXor = 10;
  localparam int unsigned RegBankXor = 13;
  localparam int unsigned RegRefCtrl = 15;
  localparam int unsigned RegRaa = 16;
  localparam int unsigned RegRaaDec = 17;
  localparam int unsigned RegHotRow = 18;
  localparam int unsigned RegRefWindow = 19;
  localparam int unsigned RegSchedWm = 20;
  localparam int unsigned RegSchedCtrl = 21;
  localparam int unsigned RegSchedPd = 22;
  localparam int unsigned RegSchedSr = 23;
  localparam int unsigned RegHostFloor = 24;
  localparam int unsigned RegPhyLat = 25;
  localparam int unsigned RegRasDev = 26;
  localparam int unsigned RegRasChan = 27;
  localparam int unsigned RegRasCtrl = 28;
  localparam int unsigned RegRasPatrol = 29;
  localparam int unsigned RegRebuild = 30;
  localparam int unsigned RegInitLen = 31;
  localparam int unsigned RegPhyCa = 32;
  localparam int unsigned RegHostCap = 33;

  localparam logic [9:0] RwWord[NumRw] = '{
      10'h004,
      10'h008,
      10'h009,
      10'h00a,
      10'h00b,
      10'h00c,
      10'h00d,
      10'h00e,
      10'h00f,
      10'h010,
      10'h014,
      10'h015,
      10'h016,
      10'h017,
      10'h018,
      10'h0c0,
      10'h0c1,
      10'h0c2,
      10'h0c3,
      10'h0c4,
      10'h100,
      10'h101,
      10'h102,
      10'h103,
      10'h104,
      10'h140,
      10'h180,
      10'h181,
      10'h182,
      10'h183,
      10'h1c0,
      10'h1c1,
      10'h141,
      10'h105
  };

  localparam logic [31:0] RwMask[NumRw] = '{
      32'h0000_07ff,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h3f3f_3f3f,
      32'h0000_003f,
      32'h0003_ffff,
      32'h0003_ffff,
      32'h0003_ffff,
      32'h0003_ffff,
      32'h0003_ffff,
      32'h0000_0ff1,
      32'h03ff_03ff,
      32'h0000_03ff,
      32'h0000_ffff,
      32'h0000_1fff,
      32'h003f_7f7f,
      32'h0003_0fff,
      32'h0000_0fff,
      32'h0000_000f,
      32'hffff_ffff,
      32'h0f3f_3f1f,
      32'hffff_ffff,
      32'hffff_ffff,
      32'h0000_ff0f,
      32'h0000_ffff,
      32'h0000_7f07,
      32'h0000_01ff,
      32'h0000_003f,
      32'hffff_ffff
  };

  localparam logic [31:0] RwReset[NumRw] = '{
      32'h0000_042c,
      32'h0120_1f00,
      32'h0c0b_0302,
      32'h100f_0e0d,
      32'h1413_1211,
      32'h1817_1615,
      32'h1c1b_1a19,
      32'h0504_1e1d,
      32'h0908_0706,
      32'h0000_000a,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0441,
      32'h00c0_0040,
      32'h0000_0040,
      32'h0000_0200,
      32'h0000_1fff,
      32'h0008_1030,
      32'h0002_0200,
      32'h0000_0000,
      32'h0000_0000,
      32'h1010_1010,
      32'h0418_1808,
      32'h1000_0010,
      32'h1000_0040,
      32'h0000_1000,
      32'h0000_1000,
      32'h0000_2000,
      32'h0000_0000,
      32'h0000_000c,
      32'h5050_5050
  };

  // Timing sets, in timing_cfg_t field order
  localparam int unsigned NumTiming = 29;
  localparam int unsigned TimingWidth = 16;

  typedef enum logic [4:0] {
    TRcd,
    TRp,
    TRas,
    TRc,
    TRrdS,
    TRrdL,
    TFaw,
    TCcdS,
    TCcdL,
    TCcdLWr,
    TWtrS,
    TWtrL,
    TRtw,
    TRtr,
    TWr,
    TRtp,
    TPpd,
    TRefsbrd,
    TXp,
    TCpded,
    TMrd,
    TMrw,
    TMrr,
    TRfc1,
    TRfcsb,
    TRfm,
    TRfmsb,
    TXs,
    TRefi
  } timing_idx_e;

  localparam logic [TimingWidth-1:0] TimingMask[NumTiming] = '{
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h00ff,
      16'h03ff,
      16'h03ff,
      16'h03ff,
      16'h03ff,
      16'h03ff,
      16'hffff
  };

  // DDR5-6400, 16 Gb
  localparam logic [TimingWidth-1:0] TimingReset[NumTiming] = '{
      16'd6,
      16'd7,
      16'd13,
      16'd20,
      16'd1,
      16'd2,
      16'd4,
      16'd1,
      16'd2,
      16'd8,
      16'd9,
      16'd12,
      16'd2,
      16'd2,
      16'd20,
      16'd4,
      16'd1,
      16'd12,
      16'd3,
      16'd1,
      16'd7,
      16'd2,
      16'd2,
      16'd118,
      16'd52,
      16'd118,
      16'd52,
      16'd122,
      16'd1560
  };

  typedef enum logic [1:0] {
    QuiesceIdle,
    QuiesceWait,
    QuiesceHold,
    QuiesceRelease
  } quiesce_state_e;

  logic [NumRw-1:0][31:0] rw_q, rw_d;
  logic [NumTiming-1:0][TimingWidth-1:0] active_q, active_d;
  logic [NumTiming-1:0][TimingWidth-1:0] shadow_q, shadow_d;
  logic enable_q, enable_d;
  logic init_start_q, init_start_d;
  logic rebuild_start_q, rebuild_start_d;
  logic commit_pending_q, commit_pending_d;
  quiesce_state_e quiesce_q, quiesce_d;
  logic quiesce_req_q;
  logic join_ack_q;
  logic [31:0] rdata_q, rdata_d;
  logic error_q, error_d;

  logic [31:0] byte_mask;
  logic        do_write;
  logic        ctrl_write;
  logic        timing_hit;
  logic        shadow_hit;
  logic [ 4:0] timing_index;
  logic        commit_now;
  logic        all_acked;
  logic        any_acked;

  assign byte_mask = {
    {8{req_strb_i[3]}}, {8{req_strb_i[2]}}, {8{req_strb_i[1]}}, {8{req_strb_i[0]}}
  };
  assign do_write = req_valid_i && req_write_i;
  assign ctrl_write = do_write && req_word_i == WordCtrl && req_strb_i[0];
  assign timing_index = req_word_i[4:0];
  assign timing_hit = req_word_i[9:5] == TimingBlock && timing_index < 5'(NumTiming);
  assign shadow_hit = req_word_i[9:5] == ShadowBlock && timing_index < 5'(NumTiming);
  assign all_acked = &quiesce_ack_i;
  assign any_acked = |quiesce_ack_i;

  // Register writes
  always_comb begin
    rw_d     = rw_q;
    shadow_d = shadow_q;
    for (int unsigned i = 0; i < NumRw; i++) begin
      if (do_write && req_word_i == RwWord[i]) begin
        rw_d[i] = (rw_q[i] & ~(byte_mask & RwMask[i])) | (req_wdata_i & byte_mask & RwMask[i]);
      end
    end
    for (int unsigned i = 0; i < NumTiming; i++) begin
      if (do_write && shadow_hit && timing_index == 5'(i)) begin
        shadow_d[i] = (shadow_q[i] & ~(byte_mask[TimingWidth-1:0] & TimingMask[i]))
                    | (req_wdata_i[TimingWidth-1:0] & byte_mask[TimingWidth-1:0] & TimingMask[i]);
      end
    end
  end

  // Control pulses
  always_comb begin
    enable_d        = enable_q;
    init_start_d    = 1'b0;
    rebuild_start_d = 1'b0;
    if (ctrl_write) begin
      enable_d        = req_wdata_i[CtrlEnable];
      init_start_d    = req_wdata_i[CtrlInitStart];
      rebuild_start_d = req_wdata_i[CtrlRebuildStart];
    end
  end

  // Quiesce for commit and join. After a release we wait for both acks to
  // drop, so a stale ack can never complete the next request.
  always_comb begin
    quiesce_d        = quiesce_q;
    commit_pending_d = commit_pending_q;
    commit_now       = 1'b0;
    if (ctrl_write && req_wdata_i[CtrlCommit]) begin
      commit_pending_d = 1'b1;
    end
    case (quiesce_q)
      QuiesceIdle: begin
        if (commit_pending_q || join_req_i) begin
          quiesce_d = QuiesceWait;
        end
      end
      QuiesceWait: begin
        if (all_acked) begin
          quiesce_d = QuiesceHold;
        end
      end
      QuiesceHold: begin
        if (commit_pending_q) begin
          commit_now       = 1'b1;
          commit_pending_d = 1'b0;
        end else if (!join_req_i) begin
          quiesce_d = QuiesceRelease;
        end
      end
      QuiesceRelease: begin
        if (!any_acked) begin
          quiesce_d = QuiesceIdle;
        end
      end
      default: quiesce_d = QuiesceIdle;
    endcase
  end

  always_comb begin
    active_d = active_q;
    if (commit_now) begin
      active_d = shadow_q;
    end
  end

  // Read data
  always_comb begin
    rdata_d = '0;
    error_d = 1'b0;
    if (req_valid_i) begin
      error_d = 1'b1;
      for (int unsigned i = 0; i < NumRw; i++) begin
        if (req_word_i == RwWord[i]) begin
          rdata_d = rdata_d | rw_q[i];
          error_d = 1'b0;
        end
      end
      if (timing_hit || shadow_hit) begin
        rdata_d = {16'd0, timing_hit ? active_q[timing_index] : shadow_q[timing_index]};
        error_d = 1'b0;
      end
      case (req_word_i)
        WordCtrl: begin
          rdata_d[CtrlEnable] = enable_q;
          error_d             = 1'b0;
        end
        WordStatus: begin
          rdata_d = {
            25'd0,
            group_idle_i,
            rebuild_status_i.rebuild_done,
            rebuild_status_i.rebuild_busy,
            commit_pending_q,
            rebuild_status_i.init_done,
            rebuild_status_i.init_busy
          };
          error_d = 1'b0;
        end
        WordId: begin
          rdata_d = IdValue;
          error_d = 1'b0;
        end
        WordMrrG0Lo, WordMrrG1Lo: begin
          rdata_d = {
            rebuild_status_i.mrr_value[req_word_i[1]][3],
            rebuild_status_i.mrr_value[req_word_i[1]][2],
            rebuild_status_i.mrr_value[req_word_i[1]][1],
            rebuild_status_i.mrr_value[req_word_i[1]][0]
          };
          error_d = 1'b0;
        end
        WordMrrG0Hi, WordMrrG1Hi: begin
          rdata_d = {24'd0, rebuild_status_i.mrr_value[req_word_i[1]][4]};
          error_d = 1'b0;
        end
        WordWalkPos0, WordWalkPos1: begin
          rdata_d = rebuild_status_i.walk_pos[req_word_i[0]];
          error_d = 1'b0;
        end
        default: ;
      endcase
      if (req_write_i) begin
        rdata_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRw; i++) begin
        rw_q[i] <= RwReset[i];
      end
      for (int unsigned i = 0; i < NumTiming; i++) begin
        active_q[i] <= TimingReset[i];
        shadow_q[i] <= TimingReset[i];
      end
      enable_q         <= 1'b0;
      init_start_q     <= 1'b0;
      rebuild_start_q  <= 1'b0;
      commit_pending_q <= 1'b0;
      quiesce_q        <= QuiesceIdle;
      quiesce_req_q    <= 1'b0;
      join_ack_q       <= 1'b0;
      rdata_q          <= '0;
      error_q          <= 1'b0;
    end else begin
      rw_q             <= rw_d;
      active_q         <= active_d;
      shadow_q         <= shadow_d;
      enable_q         <= enable_d;
      init_start_q     <= init_start_d;
      rebuild_start_q  <= rebuild_start_d;
      commit_pending_q <= commit_pending_d;
      quiesce_q        <= quiesce_d;
      quiesce_req_q    <= quiesce_d == QuiesceWait || quiesce_d == QuiesceHold;
      join_ack_q       <= quiesce_d == QuiesceHold && join_req_i && !commit_pending_d;
      rdata_q          <= rdata_d;
      error_q          <= error_d;
    end
  end

  assign rsp_rdata_o   = rdata_q;
  assign rsp_error_o   = error_q;
  assign quiesce_req_o = quiesce_req_q;
  assign join_ack_o    = join_ack_q;

  // Host and population
  assign host_cfg_o.enable = enable_q;
  for (genvar p = 0; p < NumPorts; p++) begin : g_slots
    assign host_cfg_o.rd_floor[p] = rw_q[RegHostFloor][8*p+:8];
    assign host_cfg_o.rd_cap[p]   = rw_q[RegHostCap][8*p+:8];
  end

  assign pop_cfg_o.two_dimms = rw_q[RegPop][0];
  assign pop_cfg_o.two_ranks = rw_q[RegPop][1];
  assign pop_cfg_o.bg_log2   = rw_q[RegPop][3:2];
  assign pop_cfg_o.bank_log2 = rw_q[RegPop][5:4];
  assign pop_cfg_o.row_bits  = rw_q[RegPop][10:6];

  // Address map: selects in the order group, rank, bank group, bank, row, column
  localparam int unsigned NumMapSel = 1 + RankWidth + BgWidth + BankWidth + RowWidth + ColWidth;
  localparam int unsigned SelRank = 1;
  localparam int unsigned SelBg = SelRank + RankWidth;
  localparam int unsigned SelBank = SelBg + BgWidth;
  localparam int unsigned SelRow = SelBank + BankWidth;
  localparam int unsigned SelCol = SelRow + RowWidth;

  logic [NumMapSel-1:0][MapSelWidth-1:0] map_sel;

  for (genvar k = 0; k < NumMapSel; k++) begin : g_map_sel
    assign map_sel[k] = rw_q[int'(RegMapSel)+k/4][8*(k%4)+:MapSelWidth];
  end

  assign map_cfg_o.group_sel = map_sel[0];
  for (genvar i = 0; i < RankWidth; i++) begin : g_rank_sel
    assign map_cfg_o.rank_sel[i] = map_sel[SelRank+i];
  end
  for (genvar i = 0; i < BgWidth; i++) begin : g_bg_sel
    assign map_cfg_o.bg_sel[i] = map_sel[SelBg+i];
    assign map_cfg_o.bg_xor[i] = rw_q[RegBgXor+i][RowWidth-1:0];
  end
  for (genvar i = 0; i < BankWidth; i++) begin : g_bank_sel
    assign map_cfg_o.bank_sel[i] = map_sel[SelBank+i];
    assign map_cfg_o.bank_xor[i] = rw_q[RegBankXor+i][RowWidth-1:0];
  end
  for (genvar i = 0; i < RowWidth; i++) begin : g_row_sel
    assign map_cfg_o.row_sel[i] = map_sel[SelRow+i];
  end
  for (genvar i = 0; i < ColWidth; i++) begin : g_col_sel
    assign map_cfg_o.col_sel[i] = map_sel[SelCol+i];
  end

  // Active timing set
  assign timing_cfg_o.rcd             = active_q[TRcd][7:0];
  assign timing_cfg_o.rp              = active_q[TRp][7:0];
  assign timing_cfg_o.ras             = active_q[TRas][7:0];
  assign timing_cfg_o.rc              = active_q[TRc][7:0];
  assign timing_cfg_o.rrd_s           = active_q[TRrdS][7:0];
  assign timing_cfg_o.rrd_l           = active_q[TRrdL][7:0];
  assign timing_cfg_o.faw             = active_q[TFaw][7:0];
  assign timing_cfg_o.ccd_s           = active_q[TCcdS][7:0];
  assign timing_cfg_o.ccd_l           = active_q[TCcdL][7:0];
  assign timing_cfg_o.ccd_l_wr        = active_q[TCcdLWr][7:0];
  assign timing_cfg_o.wtr_s           = active_q[TWtrS][7:0];
  assign timing_cfg_o.wtr_l           = active_q[TWtrL][7:0];
  assign timing_cfg_o.rtw             = active_q[TRtw][7:0];
  assign timing_cfg_o.rtr             = active_q[TRtr][7:0];
  assign timing_cfg_o.wr              = active_q[TWr][7:0];
  assign timing_cfg_o.rtp             = active_q[TRtp][7:0];
  assign timing_cfg_o.ppd             = active_q[TPpd][7:0];
  assign timing_cfg_o.refsbrd         = active_q[TRefsbrd][7:0];
  assign timing_cfg_o.xp              = active_q[TXp][7:0];
  assign timing_cfg_o.cpded           = active_q[TCpded][7:0];
  assign timing_cfg_o.mrd             = active_q[TMrd][7:0];
  assign timing_cfg_o.mrw             = active_q[TMrw][7:0];
  assign timing_cfg_o.mrr             = active_q[TMrr][7:0];
  assign timing_cfg_o.rfc1            = active_q[TRfc1][9:0];
  assign timing_cfg_o.rfcsb           = active_q[TRfcsb][9:0];
  assign timing_cfg_o.rfm             = active_q[TRfm][9:0];
  assign timing_cfg_o.rfmsb           = active_q[TRfmsb][9:0];
  assign timing_cfg_o.xs              = active_q[TXs][9:0];
  assign timing_cfg_o.refi            = active_q[TRefi];

  // Refresh
  assign refresh_cfg_o.same_bank      = rw_q[RegRefCtrl][0];
  assign refresh_cfg_o.postpone_max   = rw_q[RegRefCtrl][7:4];
  assign refresh_cfg_o.pullin_max     = rw_q[RegRefCtrl][11:8];
  assign refresh_cfg_o.raa_imt        = rw_q[RegRaa][9:0];
  assign refresh_cfg_o.raa_mmt        = rw_q[RegRaa][25:16];
  assign refresh_cfg_o.raa_ref_dec    = rw_q[RegRaaDec][9:0];
  assign refresh_cfg_o.hot_threshold  = rw_q[RegHotRow][15:0];
  assign refresh_cfg_o.window_refs    = rw_q[RegRefWindow][12:0];

  // Scheduler
  assign sched_cfg_o.wr_hi_wm         = rw_q[RegSchedWm][6:0];
  assign sched_cfg_o.wr_lo_wm         = rw_q[RegSchedWm][14:8];
  assign sched_cfg_o.min_batch        = rw_q[RegSchedWm][21:16];
  assign sched_cfg_o.age_cap          = rw_q[RegSchedCtrl][11:0];
  assign sched_cfg_o.page_policy      = page_policy_e'(rw_q[RegSchedCtrl][17:16]);
  assign sched_cfg_o.pd_idle          = rw_q[RegSchedPd][11:0];
  assign sched_cfg_o.sr_req           = rw_q[RegSchedSr][MaxRanks-1:0];

  // PHY
  assign phy_cfg_o.wrdata_lat         = rw_q[RegPhyLat][4:0];
  assign phy_cfg_o.rd_lat_max         = rw_q[RegPhyLat][13:8];
  assign phy_cfg_o.alert_window       = rw_q[RegPhyLat][21:16];
  assign phy_cfg_o.ca_window          = rw_q[RegPhyCa][5:0];
  assign phy_cfg_o.retry_limit        = rw_q[RegPhyLat][27:24];

  // RAS
  assign ras_cfg_o.dev_threshold      = rw_q[RegRasDev][15:0];
  assign ras_cfg_o.dev_leak_interval  = rw_q[RegRasDev][31:16];
  assign ras_cfg_o.chan_threshold     = rw_q[RegRasChan][15:0];
  assign ras_cfg_o.chan_leak_interval = rw_q[RegRasChan][31:16];
  assign ras_cfg_o.auto_mark_en       = rw_q[RegRasCtrl][0];
  assign ras_cfg_o.auto_kill_en       = rw_q[RegRasCtrl][1];
  assign ras_cfg_o.patrol_en          = rw_q[RegRasCtrl][2];
  assign ras_cfg_o.demand_en          = rw_q[RegRasCtrl][3];
  assign ras_cfg_o.demand_cap         = rw_q[RegRasCtrl][15:8];
  assign ras_cfg_o.patrol_interval    = rw_q[RegRasPatrol][15:0];

  // Rebuild and init list
  assign rebuild_cfg_o.init_start     = init_start_q;
  assign rebuild_cfg_o.init_len       = rw_q[RegInitLen][InitAddrWidth:0];
  assign rebuild_cfg_o.rebuild_start  = rebuild_start_q;
  assign rebuild_cfg_o.rebuild_chan   = rw_q[RegRebuild][2:0];
  assign rebuild_cfg_o.rebuild_share  = rw_q[RegRebuild][14:8];

  // Assertions
  `SF_ASSERT_KNOWN(RspKnown, {rdata_q, error_q}, clk_i, rst_ni)
  `SF_ASSERT_NEVER(AckWithoutRequest, join_ack_q && !quiesce_req_q, clk_i, rst_ni)
  `SF_ASSERT(CommitOnlyQuiesced, commit_now |-> all_acked || quiesce_q == QuiesceHold, clk_i,
             rst_ni)
  `SF_ASSERT(StartIsPulse, init_start_q |=> !init_start_q, clk_i, rst_ni)
  `SF_COVER(CommitSeen, commit_now, clk_i, rst_ni)
  `SF_COVER(JoinAcked, join_ack_q, clk_i, rst_ni)

endmodule
