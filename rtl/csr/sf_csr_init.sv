// Init-list RAM with its APB window and the player's read port
`include "sf_assert.svh"

module sf_csr_init
  import sf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Window access, one cycle
    input  logic                     req_valid_i,
    input  logic                     req_write_i,
    input  logic [InitAddrWidth-1:0] req_entry_i,
    input  logic                     req_high_i,
    input  logic [             31:0] req_wdata_i,
    input  logic [              3:0] req_strb_i,
    output logic                     rsp_valid_o,
    output logic [             31:0] rsp_rdata_o,

    // Player read port, data in the next cycle
    input  logic                      init_rd_en_i,
    input  logic [ InitAddrWidth-1:0] init_rd_addr_i,
    output logic [InitEntryWidth-1:0] init_rd_data_o
);

  logic [InitEntryWidth-1:0] staging_q, staging_d;
  logic                      rsp_valid_q;
  logic                      rsp_high_q;
  logic                      rsp_read_q;
  logic [              31:0] byte_mask;
  logic                      ram_req;
  logic                      ram_we;
  logic [ InitAddrWidth-1:0] ram_addr;
  logic [InitEntryWidth-1:0] ram_rdata;

  assign byte_mask = {
    {8{req_strb_i[3]}}, {8{req_strb_i[2]}}, {8{req_strb_i[1]}}, {8{req_strb_i[0]}}
  };

  // Staging register
  always_comb begin
    staging_d = staging_q;
    if (req_valid_i && req_write_i) begin
      if (req_high_i) begin
        staging_d[63:32] = (staging_q[63:32] & ~byte_mask) | (req_wdata_i & byte_mask);
      end else begin
        staging_d[31:0] = (staging_q[31:0] & ~byte_mask) | (req_wdata_i & byte_mask);
      end
    end
  end

  // RAM port. The player reads only while INIT_BUSY is set, and the register
  // block turns every window access away then, so the two never share a cycle.
  assign ram_req  = init_rd_en_i || (req_valid_i && (!req_write_i || req_high_i));
  assign ram_we   = !init_rd_en_i && req_write_i;
  assign ram_addr = init_rd_en_i ? init_rd_addr_i : req_entry_i;

  sf_ram_1rw #(
      .Width(InitEntryWidth),
      .Depth(InitListDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(staging_d),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q   <= '0;
      rsp_valid_q <= 1'b0;
      rsp_high_q  <= 1'b0;
      rsp_read_q  <= 1'b0;
    end else begin
      staging_q   <= staging_d;
      rsp_valid_q <= req_valid_i;
      rsp_high_q  <= req_high_i;
      rsp_read_q  <= !req_write_i;
    end
  end

  assign rsp_valid_o    = rsp_valid_q;
  assign rsp_rdata_o    = !rsp_read_q ? '0 : rsp_high_q ? ram_rdata[63:32] : ram_rdata[31:0];
  assign init_rd_data_o = ram_rdata;

  `SF_ASSERT_NEVER(ReqDuringResponse, req_valid_i && rsp_valid_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(WindowMeetsPlayer, req_valid_i && init_rd_en_i, clk_i, rst_ni)

endmodule
