// Write side of one group: write data buffer slots, the write arbiter and the buffer itself.
// A complete line from one port is written into a free slot in the cycle its request is taken
// by the scheduler, so the queue never holds a write without its data.
`include "sf_assert.svh"

module sf_host_wr_group
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned Depth = WdbDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Lines from the ports
    input  logic       [NumPorts-1:0]                line_valid_i,
    input  dram_addr_t [NumPorts-1:0]                line_addr_i,
    input  logic       [NumPorts-1:0][LineWidth-1:0] line_data_i,
    output logic       [NumPorts-1:0]                line_grant_o,

    // Scheduler
    output logic                           wr_req_valid_o,
    output host_wr_req_t                   wr_req_o,
    input  logic                           wr_req_ready_i,
    input  logic                           wdb_free_valid_i,
    input  logic         [WdbIdxWidth-1:0] wdb_free_slot_i,

    // Issue stage read port
    input  logic                   wdb_rd_en_i,
    input  logic [WdbIdxWidth-1:0] wdb_rd_slot_i,
    output logic [  LineWidth-1:0] wdb_rd_data_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // Slots
  logic                   slot_valid;
  logic [WdbIdxWidth-1:0] slot;
  logic                   req_take;
  logic [      Depth-1:0] slot_free;

  sf_host_free #(
      .Depth   (Depth),
      .IdxWidth(WdbIdxWidth)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (req_take),
      .release_valid_i(wdb_free_valid_i),
      .release_idx_i  (wdb_free_slot_i),
      .cand_valid_o   (slot_valid),
      .cand_idx_o     (slot),
      .free_o         (slot_free)
  );

  // Arbiter, held on its choice while the scheduler stalls
  logic [PortIdxWidth-1:0] arb_idx;
  logic                    arb_valid;
  logic                    lock_q;
  logic [PortIdxWidth-1:0] lock_port_q;
  logic [PortIdxWidth-1:0] req_port;

  sf_host_pick #(
      .N(NumPorts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (line_valid_i),
      .advance_i(wr_req_valid_o && !lock_q),
      .valid_o  (arb_valid),
      .idx_o    (arb_idx)
  );

  assign req_port       = lock_q ? lock_port_q : arb_idx;
  assign wr_req_valid_o = slot_valid && (lock_q || arb_valid);
  assign wr_req_o.addr  = line_addr_i[req_port];
  assign wr_req_o.slot  = slot;
  assign wr_req_o.port  = req_port;
  assign req_take       = wr_req_valid_o && wr_req_ready_i;

  always_comb begin
    line_grant_o = '0;
    if (req_take) begin
      line_grant_o[req_port] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_port_q <= '0;
    end else begin
      lock_q      <= wr_req_valid_o && !wr_req_ready_i;
      lock_port_q <= req_port;
    end
  end

  // Write data buffer
  sf_ram_1r1w #(
      .Width(LineWidth),
      .Depth(Depth)
  ) u_wdb (
      .clk_i  (clk_i),
      .we_i   (req_take),
      .waddr_i(slot[AddrWidth-1:0]),
      .wdata_i(line_data_i[req_port]),
      .re_i   (wdb_rd_en_i),
      .raddr_i(wdb_rd_slot_i[AddrWidth-1:0]),
      .rdata_o(wdb_rd_data_o)
  );

  // Checks
  `SF_ASSERT(ReqHeld, wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o),
             clk_i, rst_ni)
  `SF_ASSERT_NEVER(ReqWithoutLine, req_take && !line_valid_i[req_port], clk_i, rst_ni)
  `SF_ASSERT_NEVER(ReadFreeSlot, wdb_rd_en_i && slot_free[wdb_rd_slot_i], clk_i, rst_ni)
  `SF_ASSERT_KNOWN(ReqValidKnown, wr_req_valid_o, clk_i, rst_ni)
  `SF_COVER(SlotsExhausted, !slot_valid && (|line_valid_i), clk_i, rst_ni)

endmodule
