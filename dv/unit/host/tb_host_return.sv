// Return-queue bound: a line of one group is never held back for good by a stream of the other

`timescale 1ns / 1ps

module tb_host_return;
  import sf_pkg::*;
  import tb_host_setup_pkg::*;

  localparam int unsigned IdWidth = 8;
  localparam int unsigned ReturnLatency = 12;
  localparam int unsigned StreamCycles = 10000;
  localparam longint unsigned ReturnBound = 100;
  localparam int unsigned StreamBeatsMin = 8000;
  localparam int unsigned LoneRead = 40;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic         [ NumPorts-1:0]                   awvalid;
  logic         [ NumPorts-1:0]                   awready;
  logic         [ NumPorts-1:0]                   wvalid;
  logic         [ NumPorts-1:0]                   wready;
  logic         [ NumPorts-1:0]                   bvalid;
  logic         [ NumPorts-1:0][     IdWidth-1:0] bid;
  logic         [ NumPorts-1:0][             1:0] bresp;
  logic         [ NumPorts-1:0]                   arvalid;
  logic         [ NumPorts-1:0]                   arready;
  logic         [ NumPorts-1:0][     IdWidth-1:0] arid;
  logic         [ NumPorts-1:0][AxiAddrWidth-1:0] araddr;
  logic         [ NumPorts-1:0]                   rvalid;
  logic         [ NumPorts-1:0][     IdWidth-1:0] rid;
  logic         [ NumPorts-1:0][AxiDataWidth-1:0] rdata;
  logic         [ NumPorts-1:0][             1:0] rresp;
  logic         [ NumPorts-1:0]                   rlast;
  host_cfg_t                                      host_cfg;
  pop_cfg_t                                       pop_cfg;
  map_cfg_t                                       map_cfg;
  logic         [NumGroups-1:0]                   rd_req_valid;
  logic         [NumGroups-1:0]                   rd_req_ready;
  host_rd_req_t [NumGroups-1:0]                   rd_req;
  logic         [NumGroups-1:0]                   wr_req_valid;
  host_wr_req_t [NumGroups-1:0]                   wr_req;
  logic         [NumGroups-1:0]                   rrb_wr_valid;
  rd_ret_meta_t [NumGroups-1:0]                   rrb_wr_meta;
  logic         [NumGroups-1:0][ WdbIdxWidth-1:0] wdb_rd_slot;
  logic         [NumGroups-1:0][   LineWidth-1:0] wdb_rd_data;

  sf_host #(
      .IdWidth(IdWidth)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axi_awvalid_i   (awvalid),
      .axi_awready_o   (awready),
      .axi_awid_i      ('0),
      .axi_awaddr_i    ('0),
      .axi_awlen_i     ('0),
      .axi_awsize_i    ('0),
      .axi_awburst_i   ('0),
      .axi_awlock_i    ('0),
      .axi_awcache_i   ('0),
      .axi_awprot_i    ('0),
      .axi_awqos_i     ('0),
      .axi_wvalid_i    (wvalid),
      .axi_wready_o    (wready),
      .axi_wdata_i     ('0),
      .axi_wstrb_i     ('0),
      .axi_wlast_i     ('0),
      .axi_bvalid_o    (bvalid),
      .axi_bready_i    ('1),
      .axi_bid_o       (bid),
      .axi_bresp_o     (bresp),
      .axi_arvalid_i   (arvalid),
      .axi_arready_o   (arready),
      .axi_arid_i      (arid),
      .axi_araddr_i    (araddr),
      .axi_arlen_i     ({NumPorts{8'd1}}),
      .axi_arsize_i    ({NumPorts{3'd7}}),
      .axi_arburst_i   ({NumPorts{2'd1}}),
      .axi_arlock_i    ('0),
      .axi_arcache_i   ('0),
      .axi_arprot_i    ('0),
      .axi_arqos_i     ('0),
      .axi_rvalid_o    (rvalid),
      .axi_rready_i    ('1),
      .axi_rid_o       (rid),
      .axi_rdata_o     (rdata),
      .axi_rresp_o     (rresp),
      .axi_rlast_o     (rlast),
      .host_cfg_i      (host_cfg),
      .pop_cfg_i       (pop_cfg),
      .map_cfg_i       (map_cfg),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_o        (rd_req),
      .rd_req_ready_i  (rd_req_ready),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_o        (wr_req),
      .wr_req_ready_i  ('0),
      .wdb_free_valid_i('0),
      .wdb_free_slot_i ('0),
      .wdb_rd_en_i     ('0),
      .wdb_rd_slot_i   (wdb_rd_slot),
      .wdb_rd_data_o   (wdb_rd_data),
      .rrb_wr_valid_i  (rrb_wr_valid),
      .rrb_wr_meta_i   (rrb_wr_meta),
      .rrb_wr_data_i   ('0)
  );

  assign awvalid     = '0;
  assign wvalid      = '0;
  assign wdb_rd_slot = '0;

  // Scheduler stand-in: every read comes back ReturnLatency cycles after it was taken, in order
  for (genvar g = 0; g < NumGroups; g++) begin : g_sched
    host_rd_req_t    taken[$];
    longint unsigned due  [$];

    assign rd_req_ready[g] = 1'b1;

    always @(posedge clk) begin
      rrb_wr_valid[g] <= 1'b0;
      rrb_wr_meta[g]  <= '0;
      if (rst_n) begin
        if (rd_req_valid[g]) begin
          taken.push_back(rd_req[g]);
          due.push_back(cycle + ReturnLatency);
        end
        if (due.size() != 0 && due[0] <= cycle) begin
          host_rd_req_t read;
          void'(due.pop_front());
          read = taken.pop_front();
          rrb_wr_valid[g]         <= 1'b1;
          rrb_wr_meta[g].tag.slot <= read.slot;
        end
      end
    end
  end

  // Port 0 streams ID 2 reads of group 0 lines, with one ID 1 read of a group 1 line among them
  longint unsigned lone_accepted = 0;
  longint unsigned lone_returned = 0;
  int unsigned     stream_beats = 0;

  initial begin
    int unsigned sent = 0;

    arvalid           = '0;
    arid              = '0;
    araddr            = '0;
    host_cfg          = '0;
    host_cfg.rd_floor = {NumPorts{8'd16}};
    host_cfg.rd_cap   = {NumPorts{8'd80}};
    pop_cfg           = bench_population();
    map_cfg           = bench_address_map();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    host_cfg.enable = 1'b1;
    @(posedge clk);

    while (cycle < StreamCycles) begin
      arvalid[0] <= 1'b1;
      if (sent == LoneRead) begin
        arid[0]   <= IdWidth'(1);
        araddr[0] <= AxiAddrWidth'(48'h100);
      end else begin
        arid[0]   <= IdWidth'(2);
        araddr[0] <= AxiAddrWidth'(2 * (sent + 8)) << LineOffsetBits;
      end
      @(posedge clk);
      while (!arready[0]) @(posedge clk);
      if (sent == LoneRead) lone_accepted = cycle;
      sent++;
    end
    arvalid[0] <= 1'b0;
    repeat (200) @(posedge clk);

    $display("ID 1 read accepted at cycle %0d and returned at %0d, %0d beats of the ID 2 stream",
             lone_accepted, lone_returned, stream_beats);
    if (lone_returned == 0 || lone_returned - lone_accepted > ReturnBound) begin
      $display("FAIL host_return_bound: the group 1 line was held back past %0d cycles",
               ReturnBound);
    end else if (stream_beats < StreamBeatsMin) begin
      $display("FAIL host_return_bound: the group 0 stream sent only %0d beats", stream_beats);
    end else begin
      $display("PASS host_return_bound");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && rvalid[0]) begin
      if (rid[0] == IdWidth'(1) && rlast[0]) lone_returned <= cycle;
      if (rid[0] == IdWidth'(2)) stream_beats <= stream_beats + 1;
    end
  end
endmodule
