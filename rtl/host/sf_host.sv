// Host front end: four AXI4 ports into two groups.
// Each port decodes AR and AW, keeps reads in a table and writes in an AW FIFO, and offers whole
// lines to per-group arbiters that feed the schedulers. The write data and read return buffers
// sit here, one of each per group.
`include "sf_assert.svh"

module sf_host
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned IdWidth           = AxiIdWidthDflt,
    parameter int unsigned ReadTableDepth    = PortReadDepth,
    parameter int unsigned AwFifoDepth       = PortWriteDepth,
    parameter int unsigned ReturnBufferDepth = RrbDepth,
    parameter int unsigned WriteBufferDepth  = WdbDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI write address
    input  logic [NumPorts-1:0]                   axi_awvalid_i,
    output logic [NumPorts-1:0]                   axi_awready_o,
    input  logic [NumPorts-1:0][     IdWidth-1:0] axi_awid_i,
    input  logic [NumPorts-1:0][AxiAddrWidth-1:0] axi_awaddr_i,
    input  logic [NumPorts-1:0][             7:0] axi_awlen_i,
    input  logic [NumPorts-1:0][             2:0] axi_awsize_i,
    input  logic [NumPorts-1:0][             1:0] axi_awburst_i,
    input  logic [NumPorts-1:0]                   axi_awlock_i,
    input  logic [NumPorts-1:0][             3:0] axi_awcache_i,
    input  logic [NumPorts-1:0][             2:0] axi_awprot_i,
    input  logic [NumPorts-1:0][             3:0] axi_awqos_i,

    // AXI write data
    input  logic [NumPorts-1:0]                     axi_wvalid_i,
    output logic [NumPorts-1:0]                     axi_wready_o,
    input  logic [NumPorts-1:0][  AxiDataWidth-1:0] axi_wdata_i,
    input  logic [NumPorts-1:0][AxiDataWidth/8-1:0] axi_wstrb_i,
    input  logic [NumPorts-1:0]                     axi_wlast_i,

    // AXI write response
    output logic [NumPorts-1:0]              axi_bvalid_o,
    input  logic [NumPorts-1:0]              axi_bready_i,
    output logic [NumPorts-1:0][IdWidth-1:0] axi_bid_o,
    output logic [NumPorts-1:0][        1:0] axi_bresp_o,

    // AXI read address
    input  logic [NumPorts-1:0]                   axi_arvalid_i,
    output logic [NumPorts-1:0]                   axi_arready_o,
    input  logic [NumPorts-1:0][     IdWidth-1:0] axi_arid_i,
    input  logic [NumPorts-1:0][AxiAddrWidth-1:0] axi_araddr_i,
    input  logic [NumPorts-1:0][             7:0] axi_arlen_i,
    input  logic [NumPorts-1:0][             2:0] axi_arsize_i,
    input  logic [NumPorts-1:0][             1:0] axi_arburst_i,
    input  logic [NumPorts-1:0]                   axi_arlock_i,
    input  logic [NumPorts-1:0][             3:0] axi_arcache_i,
    input  logic [NumPorts-1:0][             2:0] axi_arprot_i,
    input  logic [NumPorts-1:0][             3:0] axi_arqos_i,

    // AXI read data
    output logic [NumPorts-1:0]                   axi_rvalid_o,
    input  logic [NumPorts-1:0]                   axi_rready_i,
    output logic [NumPorts-1:0][     IdWidth-1:0] axi_rid_o,
    output logic [NumPorts-1:0][AxiDataWidth-1:0] axi_rdata_o,
    output logic [NumPorts-1:0][             1:0] axi_rresp_o,
    output logic [NumPorts-1:0]                   axi_rlast_o,

    // Configuration
    input host_cfg_t host_cfg_i,
    input pop_cfg_t  pop_cfg_i,
    input map_cfg_t  map_cfg_i,

    // Requests into the group schedulers
    output logic         [NumGroups-1:0] rd_req_valid_o,
    output host_rd_req_t [NumGroups-1:0] rd_req_o,
    input  logic         [NumGroups-1:0] rd_req_ready_i,
    output logic         [NumGroups-1:0] wr_req_valid_o,
    output host_wr_req_t [NumGroups-1:0] wr_req_o,
    input  logic         [NumGroups-1:0] wr_req_ready_i,

    // Write data buffer slots released at write retirement
    input logic [NumGroups-1:0]                  wdb_free_valid_i,
    input logic [NumGroups-1:0][WdbIdxWidth-1:0] wdb_free_slot_i,

    // Write data buffer read port of the issue stage
    input  logic [NumGroups-1:0]                  wdb_rd_en_i,
    input  logic [NumGroups-1:0][WdbIdxWidth-1:0] wdb_rd_slot_i,
    output logic [NumGroups-1:0][  LineWidth-1:0] wdb_rd_data_o,

    // Read return buffer write port of the data path
    input logic         [NumGroups-1:0]                rrb_wr_valid_i,
    input rd_ret_meta_t [NumGroups-1:0]                rrb_wr_meta_i,
    input logic         [NumGroups-1:0][LineWidth-1:0] rrb_wr_data_i
);


  // Port to group wiring
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    offer_valid;
  logic       [ NumPorts-1:0][    NumGroups-1:0][TableIdxWidth-1:0] offer_entry;
  dram_addr_t [ NumPorts-1:0][    NumGroups-1:0]                    offer_addr;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    grant;
  logic       [ NumPorts-1:0][    NumGroups-1:0][  RrbIdxWidth-1:0] grant_slot;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    ready_valid;
  logic       [ NumPorts-1:0][    NumGroups-1:0][TableIdxWidth-1:0] ready_entry;
  logic       [ NumPorts-1:0][    NumGroups-1:0][  RrbIdxWidth-1:0] ready_slot;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    ready_slverr;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    readout_req;
  logic       [ NumPorts-1:0][    NumGroups-1:0][  RrbIdxWidth-1:0] readout_slot;
  logic       [NumGroups-1:0][     NumPorts-1:0][  RrbIdxWidth-1:0] grp_readout_slot;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    readout_grant;
  logic       [NumGroups-1:0][    LineWidth-1:0]                    rrb_rd_data;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    line_valid;
  dram_addr_t [ NumPorts-1:0]                                       line_addr;
  logic       [ NumPorts-1:0][    LineWidth-1:0]                    line_data;
  logic       [ NumPorts-1:0][    NumGroups-1:0]                    line_grant;

  // Same wiring seen from the groups
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_offer_valid;
  logic       [NumGroups-1:0][     NumPorts-1:0][TableIdxWidth-1:0] grp_offer_entry;
  dram_addr_t [NumGroups-1:0][     NumPorts-1:0]                    grp_offer_addr;
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_grant;
  logic       [NumGroups-1:0][  RrbIdxWidth-1:0]                    grp_grant_slot;
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_ready_valid;
  logic       [NumGroups-1:0][TableIdxWidth-1:0]                    grp_ready_entry;
  logic       [NumGroups-1:0][  RrbIdxWidth-1:0]                    grp_ready_slot;
  logic       [NumGroups-1:0]                                       grp_ready_slverr;
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_readout_req;
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_readout_grant;
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_line_valid;
  logic       [NumGroups-1:0][     NumPorts-1:0]                    grp_line_grant;

  for (genvar p = 0; p < NumPorts; p++) begin : g_cross_port
    for (genvar g = 0; g < NumGroups; g++) begin : g_cross_group
      assign grp_offer_valid[g][p]  = offer_valid[p][g];
      assign grp_offer_entry[g][p]  = offer_entry[p][g];
      assign grp_offer_addr[g][p]   = offer_addr[p][g];
      assign grant[p][g]            = grp_grant[g][p];
      assign grant_slot[p][g]       = grp_grant_slot[g];
      assign ready_valid[p][g]      = grp_ready_valid[g][p];
      assign ready_entry[p][g]      = grp_ready_entry[g];
      assign ready_slot[p][g]       = grp_ready_slot[g];
      assign ready_slverr[p][g]     = grp_ready_slverr[g];
      assign grp_readout_slot[g][p] = readout_slot[p][g];
      assign readout_grant[p][g]    = grp_readout_grant[g][p];
      assign grp_line_valid[g][p]   = line_valid[p][g];
      assign line_grant[p][g]       = grp_line_grant[g][p];
    end
  end

  // A port may ask both groups for a line in one cycle but lands one line per cycle, so a port
  // that group 0 reads out drops its request to group 1
  for (genvar p = 0; p < NumPorts; p++) begin : g_readout_req
    assign grp_readout_req[0][p] = readout_req[p][0];
    assign grp_readout_req[1][p] = readout_req[p][1] && !grp_readout_grant[0][p];
  end

  // Ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port

    sf_host_rd_port #(
        .IdWidth(IdWidth),
        .Depth  (ReadTableDepth)
    ) u_rd_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enable_i       (host_cfg_i.enable),
        .pop_cfg_i      (pop_cfg_i),
        .map_cfg_i      (map_cfg_i),
        .arvalid_i      (axi_arvalid_i[p]),
        .arready_o      (axi_arready_o[p]),
        .arid_i         (axi_arid_i[p]),
        .araddr_i       (axi_araddr_i[p]),
        .arlen_i        (axi_arlen_i[p]),
        .arsize_i       (axi_arsize_i[p]),
        .arburst_i      (axi_arburst_i[p]),
        .rvalid_o       (axi_rvalid_o[p]),
        .rready_i       (axi_rready_i[p]),
        .rid_o          (axi_rid_o[p]),
        .rdata_o        (axi_rdata_o[p]),
        .rresp_o        (axi_rresp_o[p]),
        .rlast_o        (axi_rlast_o[p]),
        .offer_valid_o  (offer_valid[p]),
        .offer_entry_o  (offer_entry[p]),
        .offer_addr_o   (offer_addr[p]),
        .grant_i        (grant[p]),
        .grant_slot_i   (grant_slot[p]),
        .ready_valid_i  (ready_valid[p]),
        .ready_entry_i  (ready_entry[p]),
        .ready_slot_i   (ready_slot[p]),
        .ready_slverr_i (ready_slverr[p]),
        .readout_req_o  (readout_req[p]),
        .readout_slot_o (readout_slot[p]),
        .readout_grant_i(readout_grant[p]),
        .rrb_rd_data_i  (rrb_rd_data)
    );

    sf_host_wr_port #(
        .IdWidth(IdWidth),
        .Depth  (AwFifoDepth)
    ) u_wr_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    (host_cfg_i.enable),
        .pop_cfg_i   (pop_cfg_i),
        .map_cfg_i   (map_cfg_i),
        .awvalid_i   (axi_awvalid_i[p]),
        .awready_o   (axi_awready_o[p]),
        .awid_i      (axi_awid_i[p]),
        .awaddr_i    (axi_awaddr_i[p]),
        .awlen_i     (axi_awlen_i[p]),
        .awsize_i    (axi_awsize_i[p]),
        .awburst_i   (axi_awburst_i[p]),
        .wvalid_i    (axi_wvalid_i[p]),
        .wready_o    (axi_wready_o[p]),
        .wdata_i     (axi_wdata_i[p]),
        .wstrb_i     (axi_wstrb_i[p]),
        .wlast_i     (axi_wlast_i[p]),
        .bvalid_o    (axi_bvalid_o[p]),
        .bready_i    (axi_bready_i[p]),
        .bid_o       (axi_bid_o[p]),
        .bresp_o     (axi_bresp_o[p]),
        .line_valid_o(line_valid[p]),
        .line_addr_o (line_addr[p]),
        .line_data_o (line_data[p]),
        .line_grant_i(line_grant[p])
    );

  end

  // Groups
  for (genvar g = 0; g < NumGroups; g++) begin : g_group

    sf_host_rd_group #(
        .Depth(ReturnBufferDepth)
    ) u_rd_group (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .floor_i        (host_cfg_i.rd_floor),
        .cap_i          (host_cfg_i.rd_cap),
        .offer_valid_i  (grp_offer_valid[g]),
        .offer_entry_i  (grp_offer_entry[g]),
        .offer_addr_i   (grp_offer_addr[g]),
        .grant_o        (grp_grant[g]),
        .grant_slot_o   (grp_grant_slot[g]),
        .rd_req_valid_o (rd_req_valid_o[g]),
        .rd_req_o       (rd_req_o[g]),
        .rd_req_ready_i (rd_req_ready_i[g]),
        .rrb_wr_valid_i (rrb_wr_valid_i[g]),
        .rrb_wr_meta_i  (rrb_wr_meta_i[g]),
        .rrb_wr_data_i  (rrb_wr_data_i[g]),
        .ready_valid_o  (grp_ready_valid[g]),
        .ready_entry_o  (grp_ready_entry[g]),
        .ready_slot_o   (grp_ready_slot[g]),
        .ready_slverr_o (grp_ready_slverr[g]),
        .readout_req_i  (grp_readout_req[g]),
        .readout_slot_i (grp_readout_slot[g]),
        .readout_grant_o(grp_readout_grant[g]),
        .rrb_rd_data_o  (rrb_rd_data[g])
    );

    sf_host_wr_group #(
        .Depth(WriteBufferDepth)
    ) u_wr_group (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .line_valid_i    (grp_line_valid[g]),
        .line_addr_i     (line_addr),
        .line_data_i     (line_data),
        .line_grant_o    (grp_line_grant[g]),
        .wr_req_valid_o  (wr_req_valid_o[g]),
        .wr_req_o        (wr_req_o[g]),
        .wr_req_ready_i  (wr_req_ready_i[g]),
        .wdb_free_valid_i(wdb_free_valid_i[g]),
        .wdb_free_slot_i (wdb_free_slot_i[g]),
        .wdb_rd_en_i     (wdb_rd_en_i[g]),
        .wdb_rd_slot_i   (wdb_rd_slot_i[g]),
        .wdb_rd_data_o   (wdb_rd_data_o[g])
    );

  end

  // AXI side checks, inputs included so a misbehaving master shows up here
  for (genvar p = 0; p < NumPorts; p++) begin : g_axi_check
    `SF_ASSERT(ArHeld,
               axi_arvalid_i[p] && !axi_arready_o[p] |=> axi_arvalid_i[p] && $stable(
                   axi_arid_i[p]
               ) && $stable(
                   axi_araddr_i[p]
               ) && $stable(
                   axi_arlen_i[p]
               ),
               clk_i, rst_ni)
    `SF_ASSERT(AwHeld,
               axi_awvalid_i[p] && !axi_awready_o[p] |=> axi_awvalid_i[p] && $stable(
                   axi_awid_i[p]
               ) && $stable(
                   axi_awaddr_i[p]
               ) && $stable(
                   axi_awlen_i[p]
               ),
               clk_i, rst_ni)
    `SF_ASSERT(WHeld,
               axi_wvalid_i[p] && !axi_wready_o[p] |=> axi_wvalid_i[p] && $stable(
                   axi_wdata_i[p]
               ) && $stable(
                   axi_wlast_i[p]
               ),
               clk_i, rst_ni)
    `SF_ASSERT_NEVER(ReadyWhileDisabled,
                     !host_cfg_i.enable && (axi_arready_o[p] || axi_awready_o[p]), clk_i, rst_ni)
    `SF_ASSERT_KNOWN(ReadyKnown, {axi_arready_o[p], axi_awready_o[p], axi_wready_o[p]}, clk_i,
                     rst_ni)
    `SF_ASSERT_KNOWN(ValidKnown, {axi_rvalid_o[p], axi_bvalid_o[p]}, clk_i, rst_ni)
    `SF_COVER(ReadAndWriteBeat,
              axi_rvalid_o[p] && axi_rready_i[p] && axi_wvalid_i[p] && axi_wready_o[p], clk_i,
              rst_ni)
  end

  // Unused AXI attributes
  logic unused_axi;
  assign unused_axi = ^{axi_awlock_i, axi_awcache_i, axi_awprot_i, axi_awqos_i, axi_arlock_i,
                        axi_arcache_i, axi_arprot_i, axi_arqos_i};

endmodule
