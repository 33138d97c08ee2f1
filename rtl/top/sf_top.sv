// Saalfeld-RAIM top level: host front end, two lockstep groups, RAS, rebuild and registers
`include "sf_assert.svh"

module sf_top
  import sf_pkg::*;
#(
  parameter int unsigned IdWidth           = AxiIdWidthDflt,

  // Queue, buffer and replay depths. The defaults are the product's, and the layout runs of the
  // larger units override them.
  parameter int unsigned ReadTableDepth    = PortReadDepth,
  parameter int unsigned AwFifoDepth       = PortWriteDepth,
  parameter int unsigned ReturnBufferDepth = RrbDepth,
  parameter int unsigned WriteBufferDepth  = WdbDepth,
  parameter int unsigned ReplayEntries     = ReplayDepth,
  parameter int unsigned AlignRecordDepth  = AlignDepth,
  parameter int unsigned ErrorLogEntries   = ErrorLogDepth,

  // Scheduler depths per group. A host write takes the write entry of its buffer slot, so the
  // scheduler's host write side is WriteBufferDepth deep.
  parameter int unsigned SchedReadDepth       = ReadQueueDepth,
  parameter int unsigned SchedMaintReadDepth  = MaintRdDepth,
  parameter int unsigned SchedMaintWriteDepth = MaintWrDepth,
  parameter int unsigned SchedStepDepth       = MaintDepth,

  // Ranks held in each scheduler's bank state. Fewer than MaxRanks only in a gate-level run of
  // a layout piece, whose population must then stay within them.
  parameter int unsigned SchedRanks = MaxRanks
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,

  // AXI write address
  input  logic [NumPorts-1:0]                                    axi_awvalid_i,
  output logic [NumPorts-1:0]                                    axi_awready_o,
  input  logic [NumPorts-1:0][IdWidth-1:0]                       axi_awid_i,
  input  logic [NumPorts-1:0][AxiAddrWidth-1:0]                  axi_awaddr_i,
  input  logic [NumPorts-1:0][7:0]                               axi_awlen_i,
  input  logic [NumPorts-1:0][2:0]                               axi_awsize_i,
  input  logic [NumPorts-1:0][1:0]                               axi_awburst_i,
  input  logic [NumPorts-1:0]                                    axi_awlock_i,
  input  logic [NumPorts-1:0][3:0]                               axi_awcache_i,
  input  logic [NumPorts-1:0][2:0]                               axi_awprot_i,
  input  logic [NumPorts-1:0][3:0]                               axi_awqos_i,

  // AXI write data
  input  logic [NumPorts-1:0]                                    axi_wvalid_i,
  output logic [NumPorts-1:0]                                    axi_wready_o,
  input  logic [NumPorts-1:0][AxiDataWidth-1:0]                  axi_wdata_i,
  input  logic [NumPorts-1:0][AxiDataWidth/8-1:0]                axi_wstrb_i,
  input  logic [NumPorts-1:0]                                    axi_wlast_i,

  // AXI write response
  output logic [NumPorts-1:0]                                    axi_bvalid_o,
  input  logic [NumPorts-1:0]                                    axi_bready_i,
  output logic [NumPorts-1:0][IdWidth-1:0]                       axi_bid_o,
  output logic [NumPorts-1:0][1:0]                               axi_bresp_o,

  // AXI read address
  input  logic [NumPorts-1:0]                                    axi_arvalid_i,
  output logic [NumPorts-1:0]                                    axi_arready_o,
  input  logic [NumPorts-1:0][IdWidth-1:0]                       axi_arid_i,
  input  logic [NumPorts-1:0][AxiAddrWidth-1:0]                  axi_araddr_i,
  input  logic [NumPorts-1:0][7:0]                               axi_arlen_i,
  input  logic [NumPorts-1:0][2:0]                               axi_arsize_i,
  input  logic [NumPorts-1:0][1:0]                               axi_arburst_i,
  input  logic [NumPorts-1:0]                                    axi_arlock_i,
  input  logic [NumPorts-1:0][3:0]                               axi_arcache_i,
  input  logic [NumPorts-1:0][2:0]                               axi_arprot_i,
  input  logic [NumPorts-1:0][3:0]                               axi_arqos_i,

  // AXI read data
  output logic [NumPorts-1:0]                                    axi_rvalid_o,
  input  logic [NumPorts-1:0]                                    axi_rready_i,
  output logic [NumPorts-1:0][IdWidth-1:0]                       axi_rid_o,
  output logic [NumPorts-1:0][AxiDataWidth-1:0]                  axi_rdata_o,
  output logic [NumPorts-1:0][1:0]                               axi_rresp_o,
  output logic [NumPorts-1:0]                                    axi_rlast_o,

  // APB4
  input  logic                                                   apb_psel_i,
  input  logic                                                   apb_penable_i,
  input  logic                                                   apb_pwrite_i,
  input  logic [ApbAddrWidth-1:0]                                apb_paddr_i,
  input  logic [31:0]                                            apb_pwdata_i,
  input  logic [3:0]                                             apb_pstrb_i,
  input  logic [2:0]                                             apb_pprot_i,
  output logic [31:0]                                            apb_prdata_o,
  output logic                                                   apb_pready_o,
  output logic                                                   apb_pslverr_o,

  output logic                                                   irq_o,

  // PHY, indexed by channel and subchannel
  output phy_row_t [NumChannels-1:0][NumGroups-1:0]              phy_row_o,
  output phy_col_t [NumChannels-1:0][NumGroups-1:0]              phy_col_o,
  output logic [NumChannels-1:0][NumGroups-1:0]                  phy_wrdata_en_o,
  output logic [NumChannels-1:0][NumGroups-1:0][BurstWidth-1:0]  phy_wrdata_o,
  input  logic [NumChannels-1:0][NumGroups-1:0]                  phy_rddata_valid_i,
  input  logic [NumChannels-1:0][NumGroups-1:0][BurstWidth-1:0]  phy_rddata_i,
  input  logic [NumChannels-1:0]                                 phy_alert_i
);

  // Configuration
  host_cfg_t       host_cfg;
  pop_cfg_t        pop_cfg;
  map_cfg_t        map_cfg;
  timing_cfg_t     timing_cfg;
  sched_cfg_t      sched_cfg;
  refresh_cfg_t    refresh_cfg;
  phy_cfg_t        phy_cfg;
  ras_cfg_t        ras_cfg;
  rebuild_cfg_t    rebuild_cfg;
  rebuild_status_t rebuild_status;

  // Host to groups
  logic [NumGroups-1:0]                 rd_req_valid;
  host_rd_req_t [NumGroups-1:0]         rd_req;
  logic [NumGroups-1:0]                 rd_req_ready;
  logic [NumGroups-1:0]                 wr_req_valid;
  host_wr_req_t [NumGroups-1:0]         wr_req;
  logic [NumGroups-1:0]                 wr_req_ready;
  logic [NumGroups-1:0]                 wdb_free_valid;
  logic [NumGroups-1:0][WdbIdxWidth-1:0] wdb_free_slot;
  logic [NumGroups-1:0]                 wdb_rd_en;
  logic [NumGroups-1:0][WdbIdxWidth-1:0] wdb_rd_slot;
  logic [NumGroups-1:0][LineWidth-1:0]  wdb_rd_data;
  logic [NumGroups-1:0]                 rrb_wr_valid;
  rd_ret_meta_t [NumGroups-1:0]         rrb_wr_meta;
  logic [NumGroups-1:0][LineWidth-1:0]  rrb_wr_data;

  // Maintenance
  logic [NumGroups-1:0]                 mnt_req_valid;
  mnt_req_t [NumGroups-1:0]             mnt_req;
  logic [NumGroups-1:0]                 mnt_req_ready;
  logic [NumGroups-1:0]                 mnt_done_valid;
  mnt_done_t [NumGroups-1:0]            mnt_done;
  logic [NumGroups-1:0]                 scrub_req_valid;
  mnt_req_t [NumGroups-1:0]             scrub_req;
  logic [NumGroups-1:0]                 scrub_req_ready;
  logic [NumGroups-1:0]                 scrub_done_valid;
  mnt_done_t [NumGroups-1:0]            scrub_done;
  logic [NumGroups-1:0]                 mdb_wr_valid;
  logic [NumGroups-1:0][MdbIdxWidth-1:0] mdb_wr_slot;
  logic [NumGroups-1:0][LineWidth-1:0]  mdb_wr_data;
  logic [NumGroups-1:0]                 mdb_wr_ue;
  logic [NumGroups-1:0]                 mdb_wr_mismatch;
  logic [NumGroups-1:0]                 mdb_rd_en;
  logic [NumGroups-1:0][MdbIdxWidth-1:0] mdb_rd_slot;
  logic [NumGroups-1:0][LineWidth-1:0]  mdb_rd_data;

  // Scheduler, refresh and issue
  refresh_req_t [NumGroups-1:0][MaxRanks-1:0] refresh_req;
  logic [NumGroups-1:0][MaxRanks-1:0]   rank_self_refresh;
  sched_col_t [NumGroups-1:0]           col_cmd;
  phy_row_t [NumGroups-1:0]             row_cmd;
  logic [NumGroups-1:0]                 rd_retire_valid;
  entry_id_t [NumGroups-1:0]            rd_retire;
  logic [NumGroups-1:0]                 wr_retire_valid;
  entry_id_t [NumGroups-1:0]            wr_retire;
  logic [NumGroups-1:0][MaxRanks-1:0]   close_ok;
  logic [NumGroups-1:0]                 col_requeue_valid;
  entry_id_t [NumGroups-1:0]            col_requeue;
  logic [NumGroups-1:0]                 pick_stop;
  logic [NumGroups-1:0]                 banks_closed;
  phy_row_t [NumGroups-1:0]             row_retire;
  phy_row_t [NumGroups-1:0]             row_requeue;
  logic                                 quiesce_req;
  logic [NumGroups-1:0]                 quiesce_ack;
  logic [NumGroups-1:0]                 sched_idle;
  logic [NumGroups-1:0]                 issue_idle;
  logic [NumGroups-1:0]                 align_idle;
  logic [NumGroups-1:0]                 group_idle;

  // Player
  logic                                 init_rd_en;
  logic [InitAddrWidth-1:0]             init_rd_addr;
  logic [InitEntryWidth-1:0]            init_rd_data;
  logic [NumGroups-1:0]                 inj_valid;
  inj_cmd_t [NumGroups-1:0]             inj_cmd;
  logic [NumGroups-1:0]                 inj_ready;
  logic [NumGroups-1:0]                 player_rewind;
  sf_issue_pkg::player_pos_t [NumGroups-1:0] player_pos;
  sf_issue_pkg::player_pos_t [NumGroups-1:0] player_rewind_pos;
  logic [NumGroups-1:0]                 player_held;
  logic [NumGroups-1:0][InitRetireLanes-1:0] player_retire;
  sf_issue_pkg::player_pos_t [NumGroups-1:0][InitRetireLanes-1:0] player_retire_pos;
  phy_row_t [NumGroups-1:0]             power_want;
  logic [NumGroups-1:0]                 power_send;
  phy_row_t                             power_cmd;
  logic                                 power_stop;
  logic [NumGroups-1:0][NumChannels-1:0] power_row_mask;
  logic [NumGroups-1:0]                 issue_busy;
  logic [NumGroups-1:0]                 retry_busy;
  logic [NumChannels-1:0]               chan_killed;
  logic [NumGroups-1:0]                 mrr_valid;
  logic [NumGroups-1:0][NumChannels-1:0][7:0] mrr_data;
  logic                                 join_req;
  logic                                 join_ack;
  logic                                 join_refresh;
  logic [NumGroups-1:0]                 join_refresh_done;
  logic [NumGroups-1:0]                 join_refresh_issue;
  rebuild_end_t                         rebuild_end;

  // Write data path
  logic [NumGroups-1:0]                 wr_line_valid;
  logic [NumGroups-1:0][LineWidth-1:0]  wr_line;
  wr_meta_t [NumGroups-1:0]             wr_meta;
  logic [NumGroups-1:0]                 enc_in_valid;
  logic [NumGroups-1:0][NumChannels-1:0][ChanDataWidth-1:0] enc_in_data;
  wr_meta_t [NumGroups-1:0]             enc_in_meta;
  logic [NumGroups-1:0]                 enc_out_valid;
  logic [NumGroups-1:0][NumChannels-1:0][BurstWidth-1:0] enc_out_data;

  // Read data path
  logic [NumGroups-1:0]                 exp_valid;
  exp_rd_t [NumGroups-1:0]              exp_rd;
  logic [NumGroups-1:0]                 align_flush;
  logic [NumGroups-1:0]                 exp_retire;
  logic [NumGroups-1:0]                 align_retired;
  logic [NumGroups-1:0]                 stripe_valid;
  stripe_meta_t [NumGroups-1:0]         stripe_meta;
  logic [NumGroups-1:0][NumChannels-1:0][BurstWidth-1:0] stripe_data;
  logic [NumGroups-1:0]                 dec_valid;
  stripe_meta_t [NumGroups-1:0]         dec_meta;
  logic [NumGroups-1:0][NumChannels-1:0][BurstWidth-1:0] dec_data;
  chan_dec_t [NumGroups-1:0][NumChannels-1:0] dec_status;
  logic [NumGroups-1:0]                 event_valid;
  dec_event_t [NumGroups-1:0]           dec_event;
  logic [NumGroups-1:0][NumChannels-1:0] orphan;

  // RAS and rebuild
  group_marks_t [NumGroups-1:0]         marks;
  chan_state_e [NumChannels-1:0]        chan_state;
  logic [NumGroups-1:0][NumChannels-1:0] alert_retry;
  logic [NumGroups-1:0][NumChannels-1:0] alert_stuck;
  logic                                 rb_set_valid;
  logic [2:0]                           rb_set_chan;
  chan_state_e                          rb_set_state;
  logic [NumGroups-1:0]                 walk_active;
  walk_pos_t [NumGroups-1:0]            watermark;
  reg_req_t                             ras_reg_req;
  reg_rsp_t                             ras_reg_rsp;

  // PHY ports per group before the channel-major reordering
  phy_row_t [NumGroups-1:0][NumChannels-1:0]              grp_phy_row;
  phy_col_t [NumGroups-1:0][NumChannels-1:0]              grp_phy_col;
  logic [NumGroups-1:0][NumChannels-1:0]                  grp_wrdata_en;
  logic [NumGroups-1:0][NumChannels-1:0][BurstWidth-1:0]  grp_wrdata;
  logic [NumGroups-1:0][NumChannels-1:0]                  grp_rddata_valid;
  logic [NumGroups-1:0][NumChannels-1:0][BurstWidth-1:0]  grp_rddata;

  for (genvar c = 0; c < NumChannels; c++) begin : g_phy_chan
    for (genvar g = 0; g < NumGroups; g++) begin : g_phy_grp
      assign phy_row_o[c][g]       = grp_phy_row[g][c];
      assign phy_col_o[c][g]       = grp_phy_col[g][c];
      assign phy_wrdata_en_o[c][g] = grp_wrdata_en[g][c];
      assign phy_wrdata_o[c][g]    = grp_wrdata[g][c];
      assign grp_rddata_valid[g][c] = phy_rddata_valid_i[c][g];
      assign grp_rddata[g][c]       = phy_rddata_i[c][g];
    end
  end

  assign group_idle = sched_idle & issue_idle & align_idle & {NumGroups{!power_stop}};

  // Registers
  sf_csr u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .psel_i           (apb_psel_i),
    .penable_i        (apb_penable_i),
    .pwrite_i         (apb_pwrite_i),
    .paddr_i          (apb_paddr_i),
    .pwdata_i         (apb_pwdata_i),
    .pstrb_i          (apb_pstrb_i),
    .pprot_i          (apb_pprot_i),
    .prdata_o         (apb_prdata_o),
    .pready_o         (apb_pready_o),
    .pslverr_o        (apb_pslverr_o),
    .host_cfg_o       (host_cfg),
    .pop_cfg_o        (pop_cfg),
    .map_cfg_o        (map_cfg),
    .timing_cfg_o     (timing_cfg),
    .sched_cfg_o      (sched_cfg),
    .refresh_cfg_o    (refresh_cfg),
    .phy_cfg_o        (phy_cfg),
    .ras_cfg_o        (ras_cfg),
    .rebuild_cfg_o    (rebuild_cfg),
    .init_rd_en_i     (init_rd_en),
    .init_rd_addr_i   (init_rd_addr),
    .init_rd_data_o   (init_rd_data),
    .ras_reg_req_o    (ras_reg_req),
    .ras_reg_rsp_i    (ras_reg_rsp),
    .rebuild_status_i (rebuild_status),
    .quiesce_req_o    (quiesce_req),
    .quiesce_ack_i    (quiesce_ack),
    .group_idle_i     (group_idle),
    .join_req_i       (join_req),
    .join_ack_o       (join_ack)
  );

  // Host front end
  sf_host #(
    .IdWidth          (IdWidth),
    .ReadTableDepth   (ReadTableDepth),
    .AwFifoDepth      (AwFifoDepth),
    .ReturnBufferDepth(ReturnBufferDepth),
    .WriteBufferDepth (WriteBufferDepth)
  ) u_host (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .axi_awvalid_i    (axi_awvalid_i),
    .axi_awready_o    (axi_awready_o),
    .axi_awid_i       (axi_awid_i),
    .axi_awaddr_i     (axi_awaddr_i),
    .axi_awlen_i      (axi_awlen_i),
    .axi_awsize_i     (axi_awsize_i),
    .axi_awburst_i    (axi_awburst_i),
    .axi_awlock_i     (axi_awlock_i),
    .axi_awcache_i    (axi_awcache_i),
    .axi_awprot_i     (axi_awprot_i),
    .axi_awqos_i      (axi_awqos_i),
    .axi_wvalid_i     (axi_wvalid_i),
    .axi_wready_o     (axi_wready_o),
    .axi_wdata_i      (axi_wdata_i),
    .axi_wstrb_i      (axi_wstrb_i),
    .axi_wlast_i      (axi_wlast_i),
    .axi_bvalid_o     (axi_bvalid_o),
    .axi_bready_i     (axi_bready_i),
    .axi_bid_o        (axi_bid_o),
    .axi_bresp_o      (axi_bresp_o),
    .axi_arvalid_i    (axi_arvalid_i),
    .axi_arready_o    (axi_arready_o),
    .axi_arid_i       (axi_arid_i),
    .axi_araddr_i     (axi_araddr_i),
    .axi_arlen_i      (axi_arlen_i),
    .axi_arsize_i     (axi_arsize_i),
    .axi_arburst_i    (axi_arburst_i),
    .axi_arlock_i     (axi_arlock_i),
    .axi_arcache_i    (axi_arcache_i),
    .axi_arprot_i     (axi_arprot_i),
    .axi_arqos_i      (axi_arqos_i),
    .axi_rvalid_o     (axi_rvalid_o),
    .axi_rready_i     (axi_rready_i),
    .axi_rid_o        (axi_rid_o),
    .axi_rdata_o      (axi_rdata_o),
    .axi_rresp_o      (axi_rresp_o),
    .axi_rlast_o      (axi_rlast_o),
    .host_cfg_i       (host_cfg),
    .pop_cfg_i        (pop_cfg),
    .map_cfg_i        (map_cfg),
    .rd_req_valid_o   (rd_req_valid),
    .rd_req_o         (rd_req),
    .rd_req_ready_i   (rd_req_ready),
    .wr_req_valid_o   (wr_req_valid),
    .wr_req_o         (wr_req),
    .wr_req_ready_i   (wr_req_ready),
    .wdb_free_valid_i (wdb_free_valid),
    .wdb_free_slot_i  (wdb_free_slot),
    .wdb_rd_en_i      (wdb_rd_en),
    .wdb_rd_slot_i    (wdb_rd_slot),
    .wdb_rd_data_o    (wdb_rd_data),
    .rrb_wr_valid_i   (rrb_wr_valid),
    .rrb_wr_meta_i    (rrb_wr_meta),
    .rrb_wr_data_i    (rrb_wr_data)
  );

  // Groups
  for (genvar g = 0; g < NumGroups; g++) begin : g_group

    sf_refresh u_refresh (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (host_cfg.enable),
      .pop_cfg_i           (pop_cfg),
      .timing_cfg_i        (timing_cfg),
      .refresh_cfg_i       (refresh_cfg),
      .row_issue_i         (row_cmd[g]),
      .join_issue_i        (join_refresh_issue[g]),
      .row_retire_i        (row_retire[g]),
      .row_requeue_i       (row_requeue[g]),
      .rank_self_refresh_i (rank_self_refresh[g]),
      .refresh_req_o       (refresh_req[g])
    );

    sf_sched #(
      .ReadDepth      (SchedReadDepth),
      .WriteDepth     (WriteBufferDepth),
      .MaintReadDepth (SchedMaintReadDepth),
      .MaintWriteDepth(SchedMaintWriteDepth),
      .StepDepth      (SchedStepDepth),
      .Ranks          (SchedRanks)
    ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (host_cfg.enable),
      .pop_cfg_i           (pop_cfg),
      .timing_cfg_i        (timing_cfg),
      .sched_cfg_i         (sched_cfg),
      .rd_req_valid_i      (rd_req_valid[g]),
      .rd_req_i            (rd_req[g]),
      .rd_req_ready_o      (rd_req_ready[g]),
      .wr_req_valid_i      (wr_req_valid[g]),
      .wr_req_i            (wr_req[g]),
      .wr_req_ready_o      (wr_req_ready[g]),
      .wdb_free_valid_o    (wdb_free_valid[g]),
      .wdb_free_slot_o     (wdb_free_slot[g]),
      .mnt_req_valid_i     (mnt_req_valid[g]),
      .mnt_req_i           (mnt_req[g]),
      .mnt_req_ready_o     (mnt_req_ready[g]),
      .mnt_done_valid_o    (mnt_done_valid[g]),
      .mnt_done_o          (mnt_done[g]),
      .mdb_wr_valid_i      (mdb_wr_valid[g]),
      .mdb_wr_slot_i       (mdb_wr_slot[g]),
      .mdb_wr_data_i       (mdb_wr_data[g]),
      .mdb_wr_ue_i         (mdb_wr_ue[g]),
      .mdb_wr_mismatch_i   (mdb_wr_mismatch[g]),
      .mdb_rd_en_i         (mdb_rd_en[g]),
      .mdb_rd_slot_i       (mdb_rd_slot[g]),
      .mdb_rd_data_o       (mdb_rd_data[g]),
      .refresh_req_i       (refresh_req[g]),
      .rank_self_refresh_o (rank_self_refresh[g]),
      .col_cmd_o           (col_cmd[g]),
      .row_cmd_o           (row_cmd[g]),
      .rd_retire_valid_i   (rd_retire_valid[g]),
      .rd_retire_i         (rd_retire[g]),
      .wr_retire_valid_i   (wr_retire_valid[g]),
      .wr_retire_i         (wr_retire[g]),
      .col_requeue_valid_i (col_requeue_valid[g]),
      .col_requeue_i       (col_requeue[g]),
      .pick_stop_i         (pick_stop[g] || power_stop),
      .banks_closed_i      (banks_closed[g]),
      .close_ok_o          (close_ok[g]),
      .power_want_o        (power_want[g]),
      .power_send_i        (power_send[g]),
      .power_cmd_i         (power_cmd),
      .quiesce_req_i       (quiesce_req),
      .quiesce_ack_o       (quiesce_ack[g]),
      .idle_o              (sched_idle[g]),
      .join_i              (join_req),
      .join_refresh_i      (join_refresh),
      .join_refresh_done_o (join_refresh_done[g]),
      .join_refresh_issue_o(join_refresh_issue[g])
    );

    sf_issue #(
      .ReplayEntries(ReplayEntries)
    ) u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .phy_cfg_i           (phy_cfg),
      .chan_state_i        (chan_state),
      .walk_active_i       (walk_active[g]),
      .watermark_i         (watermark[g]),
      .col_cmd_i           (col_cmd[g]),
      .row_cmd_i           (row_cmd[g]),
      .pick_stop_o         (pick_stop[g]),
      .rd_retire_valid_o   (rd_retire_valid[g]),
      .rd_retire_o         (rd_retire[g]),
      .wr_retire_valid_o   (wr_retire_valid[g]),
      .wr_retire_o         (wr_retire[g]),
      .col_requeue_valid_o (col_requeue_valid[g]),
      .col_requeue_o       (col_requeue[g]),
      .row_retire_o        (row_retire[g]),
      .row_requeue_o       (row_requeue[g]),
      .banks_closed_o      (banks_closed[g]),
      .close_ok_i          (close_ok[g]),
      .power_stop_i        (power_stop),
      .row_mask_i          (power_row_mask[g]),
      .issue_busy_o        (issue_busy[g]),
      .retry_busy_o        (retry_busy[g]),
      .inj_valid_i         (inj_valid[g]),
      .inj_cmd_i           (inj_cmd[g]),
      .inj_ready_o         (inj_ready[g]),
      .inj_pos_i           (player_pos[g]),
      .player_rewind_o     (player_rewind[g]),
      .player_rewind_pos_o (player_rewind_pos[g]),
      .player_held_o       (player_held[g]),
      .player_retire_o     (player_retire[g]),
      .player_retire_pos_o (player_retire_pos[g]),
      .wdb_rd_en_o         (wdb_rd_en[g]),
      .wdb_rd_slot_o       (wdb_rd_slot[g]),
      .wdb_rd_data_i       (wdb_rd_data[g]),
      .mdb_rd_en_o         (mdb_rd_en[g]),
      .mdb_rd_slot_o       (mdb_rd_slot[g]),
      .mdb_rd_data_i       (mdb_rd_data[g]),
      .wr_line_valid_o     (wr_line_valid[g]),
      .wr_line_o           (wr_line[g]),
      .wr_meta_o           (wr_meta[g]),
      .enc_valid_i         (enc_out_valid[g]),
      .enc_data_i          (enc_out_data[g]),
      .exp_valid_o         (exp_valid[g]),
      .exp_o               (exp_rd[g]),
      .exp_retire_o        (exp_retire[g]),
      .align_retired_i     (align_retired[g]),
      .align_flush_o       (align_flush[g]),
      .alert_i             (phy_alert_i),
      .alert_retry_o       (alert_retry[g]),
      .alert_stuck_o       (alert_stuck[g]),
      .phy_row_o           (grp_phy_row[g]),
      .phy_col_o           (grp_phy_col[g]),
      .phy_wrdata_en_o     (grp_wrdata_en[g]),
      .phy_wrdata_o        (grp_wrdata[g]),
      .idle_o              (issue_idle[g])
    );

    sf_align #(
      .RecordDepth(AlignRecordDepth)
    ) u_align (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phy_cfg_i          (phy_cfg),
      .chan_state_i       (chan_state),
      .exp_valid_i        (exp_valid[g]),
      .exp_i              (exp_rd[g]),
      .retire_i           (exp_retire[g]),
      .retired_o          (align_retired[g]),
      .flush_i            (align_flush[g]),
      .phy_rddata_valid_i (grp_rddata_valid[g]),
      .phy_rddata_i       (grp_rddata[g]),
      .stripe_valid_o     (stripe_valid[g]),
      .stripe_meta_o      (stripe_meta[g]),
      .stripe_data_o      (stripe_data[g]),
      .mrr_valid_o        (mrr_valid[g]),
      .mrr_data_o         (mrr_data[g]),
      .orphan_o           (orphan[g]),
      .idle_o             (align_idle[g])
    );

    sf_ecc u_ecc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enc_in_valid_i  (enc_in_valid[g]),
      .enc_in_data_i   (enc_in_data[g]),
      .enc_in_meta_i   (enc_in_meta[g]),
      .enc_out_valid_o (enc_out_valid[g]),
      .enc_out_data_o  (enc_out_data[g]),
      .marks_i         (marks[g]),
      .stripe_valid_i  (stripe_valid[g]),
      .stripe_meta_i   (stripe_meta[g]),
      .stripe_data_i   (stripe_data[g]),
      .dec_valid_o     (dec_valid[g]),
      .dec_meta_o      (dec_meta[g]),
      .dec_data_o      (dec_data[g]),
      .dec_status_o    (dec_status[g])
    );

    sf_raim u_raim (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_line_valid_i (wr_line_valid[g]),
      .wr_line_i       (wr_line[g]),
      .wr_meta_i       (wr_meta[g]),
      .enc_in_valid_o  (enc_in_valid[g]),
      .enc_in_data_o   (enc_in_data[g]),
      .enc_in_meta_o   (enc_in_meta[g]),
      .dec_valid_i     (dec_valid[g]),
      .dec_meta_i      (dec_meta[g]),
      .dec_data_i      (dec_data[g]),
      .dec_status_i    (dec_status[g]),
      .rrb_wr_valid_o  (rrb_wr_valid[g]),
      .rrb_wr_meta_o   (rrb_wr_meta[g]),
      .rrb_wr_data_o   (rrb_wr_data[g]),
      .mdb_wr_valid_o  (mdb_wr_valid[g]),
      .mdb_wr_slot_o   (mdb_wr_slot[g]),
      .mdb_wr_data_o   (mdb_wr_data[g]),
      .mdb_wr_ue_o     (mdb_wr_ue[g]),
      .mdb_wr_mismatch_o (mdb_wr_mismatch[g]),
      .event_valid_o   (event_valid[g]),
      .event_o         (dec_event[g])
    );

  end

  // Power-state gate of both groups
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      chan_killed[c] = (chan_state[c] == CH_KILLED);
    end
  end

  sf_issue_power u_power (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alert_window_i (phy_cfg.alert_window),
    .alert_i        (phy_alert_i),
    .killed_i       (chan_killed),
    .want_i         (power_want),
    .issue_busy_i   (issue_busy),
    .retry_busy_i   (retry_busy),
    .stop_o         (power_stop),
    .send_o         (power_send),
    .send_cmd_o     (power_cmd),
    .row_mask_o     (power_row_mask)
  );

  // RAS
  sf_ras #(
    .LogDepth(ErrorLogEntries)
  ) u_ras (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ras_cfg_i          (ras_cfg),
    .pop_cfg_i          (pop_cfg),
    .event_valid_i      (event_valid),
    .event_i            (dec_event),
    .orphan_i           (orphan),
    .alert_retry_i      (alert_retry[0]),
    .alert_stuck_i      (alert_stuck[0]),
    .marks_o            (marks),
    .chan_state_o       (chan_state),
    .rb_set_valid_i     (rb_set_valid),
    .rb_set_chan_i      (rb_set_chan),
    .rb_set_state_i     (rb_set_state),
    .scrub_req_valid_o  (scrub_req_valid),
    .scrub_req_o        (scrub_req),
    .scrub_req_ready_i  (scrub_req_ready),
    .scrub_done_valid_i (scrub_done_valid),
    .scrub_done_i       (scrub_done),
    .rebuild_end_i      (rebuild_end),
    .reg_req_i          (ras_reg_req),
    .reg_rsp_o          (ras_reg_rsp),
    .irq_o              (irq_o)
  );

  // Init-list player and rebuild
  sf_rebuild #(
    .StepDepth(SchedStepDepth)
  ) u_rebuild (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .enable_i           (host_cfg.enable),
    .rebuild_cfg_i      (rebuild_cfg),
    .pop_cfg_i          (pop_cfg),
    .chan_state_i       (chan_state),
    .init_rd_en_o       (init_rd_en),
    .init_rd_addr_o     (init_rd_addr),
    .init_rd_data_i     (init_rd_data),
    .inj_valid_o        (inj_valid),
    .inj_cmd_o          (inj_cmd),
    .inj_ready_i        (inj_ready),
    .player_rewind_i    (player_rewind),
    .player_pos_o       (player_pos),
    .player_rewind_pos_i(player_rewind_pos),
    .player_held_i      (player_held),
    .player_retire_i    (player_retire),
    .player_retire_pos_i(player_retire_pos),
    .mrr_valid_i        (mrr_valid),
    .mrr_data_i         (mrr_data),
    .rb_set_valid_o     (rb_set_valid),
    .rb_set_chan_o      (rb_set_chan),
    .rb_set_state_o     (rb_set_state),
    .walk_active_o      (walk_active),
    .watermark_o        (watermark),
    .join_req_o         (join_req),
    .join_ack_i         (join_ack),
    .join_refresh_o     (join_refresh),
    .join_refresh_done_i(join_refresh_done),
    .quiesce_i          (quiesce_req),
    .scrub_req_valid_i  (scrub_req_valid),
    .scrub_req_i        (scrub_req),
    .scrub_req_ready_o  (scrub_req_ready),
    .scrub_done_valid_o (scrub_done_valid),
    .scrub_done_o       (scrub_done),
    .mnt_req_valid_o    (mnt_req_valid),
    .mnt_req_o          (mnt_req),
    .mnt_req_ready_i    (mnt_req_ready),
    .mnt_done_valid_i   (mnt_done_valid),
    .mnt_done_i         (mnt_done),
    .status_o           (rebuild_status),
    .rebuild_end_o      (rebuild_end)
  );

endmodule
