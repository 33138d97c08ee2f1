// Write side of one AXI port: shape check, decode, AW FIFO, line assembly and B.
// W beats fill a two-line buffer against the AW at the head of the FIFO. A complete line goes to
// its group arbiter, and an errored write completes here, so B always leaves in AW order. Both
// wait for room in the B FIFO, which keeps the point where B is queued equal to the enqueue.
`include "sf_assert.svh"

module sf_host_wr_port
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned IdWidth = AxiIdWidthDflt,
    parameter int unsigned Depth   = PortWriteDepth
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     enable_i,
    input pop_cfg_t pop_cfg_i,
    input map_cfg_t map_cfg_i,

    // AXI write address
    input  logic                    awvalid_i,
    output logic                    awready_o,
    input  logic [     IdWidth-1:0] awid_i,
    input  logic [AxiAddrWidth-1:0] awaddr_i,
    input  logic [    LenWidth-1:0] awlen_i,
    input  logic [             2:0] awsize_i,
    input  logic [             1:0] awburst_i,

    // AXI write data
    input  logic                      wvalid_i,
    output logic                      wready_o,
    input  logic [  AxiDataWidth-1:0] wdata_i,
    input  logic [AxiDataWidth/8-1:0] wstrb_i,
    input  logic                      wlast_i,

    // AXI write response
    output logic               bvalid_o,
    input  logic               bready_i,
    output logic [IdWidth-1:0] bid_o,
    output logic [        1:0] bresp_o,

    // Complete line to a group write arbiter
    output logic       [NumGroups-1:0] line_valid_o,
    output dram_addr_t                 line_addr_o,
    output logic       [LineWidth-1:0] line_data_o,
    input  logic       [NumGroups-1:0] line_grant_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Lines = 2;
  localparam int unsigned BDepth = 2;

  typedef struct packed {
    logic [IdWidth-1:0]  id;
    logic [LenWidth-1:0] len;
    logic                shape_err;
  } aw_meta_t;

  typedef struct packed {
    logic                group;
    dram_addr_t          addr;
    logic [IdWidth-1:0]  id;
    logic [LenWidth-1:0] len;
    axi_resp_e           resp;
  } aw_entry_t;

  typedef struct packed {
    logic               group;
    dram_addr_t         addr;
    logic [IdWidth-1:0] id;
    axi_resp_e          resp;
  } line_info_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    axi_resp_e          resp;
  } b_entry_t;

  // Outstanding writes, counted from AW to B
  logic [CountWidth-1:0] outstanding_q;
  logic                  aw_take;
  logic                  b_take;

  assign awready_o = enable_i && (outstanding_q < CountWidth'(Depth));
  assign aw_take   = awvalid_i && awready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(aw_take) - CountWidth'(b_take);
    end
  end

  // Shape check, decoded in the same cycle by the first map stage
  aw_meta_t aw_meta;
  logic     shape_ok;

  assign shape_ok = line_shape_ok(awlen_i, awsize_i, awburst_i,
                                  awaddr_i[LineOffsetBits-1:0]);
  assign aw_meta.id = awid_i;
  assign aw_meta.len = awlen_i;
  assign aw_meta.shape_err = !shape_ok;

  // Decode
  logic       map_valid;
  logic       map_group;
  dram_addr_t map_addr;
  logic       map_decerr;
  aw_meta_t   map_meta;
  aw_entry_t  map_entry;

  sf_map #(
      .MetaWidth($bits(aw_meta_t))
  ) u_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pop_cfg_i  (pop_cfg_i),
      .map_cfg_i  (map_cfg_i),
      .valid_i    (aw_take),
      .line_addr_i(awaddr_i[AxiAddrWidth-1:LineOffsetBits]),
      .meta_i     (aw_meta),
      .valid_o    (map_valid),
      .group_o    (map_group),
      .addr_o     (map_addr),
      .decerr_o   (map_decerr),
      .meta_o     (map_meta)
  );

  assign map_entry.group = map_group;
  assign map_entry.addr  = map_addr;
  assign map_entry.id    = map_meta.id;
  assign map_entry.len   = map_meta.len;
  assign map_entry.resp  = map_meta.shape_err ? AXI_SLVERR : (map_decerr ? AXI_DECERR : AXI_OKAY);

  // AW FIFO, never full because it holds only outstanding writes
  aw_entry_t                         aw_head;
  logic                              aw_empty;
  logic                              aw_full;
  logic                              aw_pop;
  logic      [$clog2(Depth + 1)-1:0] aw_count;

  sf_fifo #(
      .Width($bits(aw_entry_t)),
      .Depth(Depth)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (map_valid),
      .data_i (map_entry),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .full_o (aw_full),
      .count_o(aw_count)
  );

  // Line assembly
  logic       [   Lines-1:0][LineWidth-1:0] line_data_q;
  line_info_t [   Lines-1:0]                line_info_q;
  logic                                     head_q;
  logic                                     tail_q;
  logic       [         1:0]                count_q;
  logic       [LenWidth-1:0]                beat_q;
  logic                                     strb_err_q;
  logic                                     w_take;
  logic                                     w_last;
  logic                                     strb_bad;
  line_info_t                               tail_info;

  assign wready_o = !aw_empty && (count_q < 2'(Lines));
  assign w_take   = wvalid_i && wready_o;
  assign w_last   = (beat_q == aw_head.len);
  assign strb_bad = (wstrb_i != '1);
  assign aw_pop   = w_take && w_last;

  always_comb begin
    tail_info.group = aw_head.group;
    tail_info.addr  = aw_head.addr;
    tail_info.id    = aw_head.id;
    tail_info.resp  = aw_head.resp;
    // A strobe error is a shape error, so it wins over DECERR
    if (strb_err_q || strb_bad) begin
      tail_info.resp = AXI_SLVERR;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      if (beat_q[0]) begin
        line_data_q[tail_q][LineWidth-1:AxiDataWidth] <= wdata_i;
      end else begin
        line_data_q[tail_q][AxiDataWidth-1:0] <= wdata_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_info_q <= '0;
      beat_q      <= '0;
      strb_err_q  <= 1'b0;
    end else if (w_take) begin
      if (w_last) begin
        line_info_q[tail_q] <= tail_info;
        beat_q              <= '0;
        strb_err_q          <= 1'b0;
      end else begin
        beat_q     <= beat_q + 1'b1;
        strb_err_q <= strb_err_q || strb_bad;
      end
    end
  end

  // Head line: enqueue into its group, or answer an error here
  line_info_t                        head_info;
  logic                              b_full;
  logic                              b_empty;
  logic                              head_valid;
  logic                              head_err;
  logic                              head_done;
  b_entry_t                          b_push_entry;
  b_entry_t                          b_head;
  logic       [$clog2(BDepth+1)-1:0] b_count;

  assign head_info  = line_info_q[head_q];
  assign head_valid = (count_q != '0) && !b_full;
  assign head_err   = (head_info.resp != AXI_OKAY);
  assign head_done  = (head_valid && head_err) || (|line_grant_i);

  for (genvar g = 0; g < NumGroups; g++) begin : g_line
    assign line_valid_o[g] = head_valid && !head_err && (head_info.group == (g != 0));
  end
  assign line_addr_o = head_info.addr;
  assign line_data_o = line_data_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (w_take && w_last) begin
        tail_q <= !tail_q;
      end
      if (head_done) begin
        head_q <= !head_q;
      end
      count_q <= count_q + 2'(w_take && w_last) - 2'(head_done);
    end
  end

  // B in AW order
  assign b_push_entry.id   = head_info.id;
  assign b_push_entry.resp = head_info.resp;

  sf_fifo #(
      .Width($bits(b_entry_t)),
      .Depth(BDepth)
  ) u_b_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (head_done),
      .data_i (b_push_entry),
      .pop_i  (b_take),
      .data_o (b_head),
      .empty_o(b_empty),
      .full_o (b_full),
      .count_o(b_count)
  );

  assign bvalid_o = !b_empty;
  assign bid_o    = bvalid_o ? b_head.id : '0;
  assign bresp_o  = bvalid_o ? b_head.resp : AXI_OKAY;
  assign b_take   = bvalid_o && bready_i;

  // Checks
  `SF_ASSERT(WritesInRange, outstanding_q <= CountWidth'(Depth), clk_i, rst_ni)
  `SF_ASSERT(AwFifoWithinOutstanding, aw_count <= outstanding_q, clk_i, rst_ni)
  `SF_ASSERT(BFifoWithinOutstanding, CountWidth'(b_count) <= outstanding_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(AwFifoOverflow, map_valid && aw_full, clk_i, rst_ni)
  `SF_ASSERT_NEVER(WlastMismatch, w_take && (wlast_i != w_last), clk_i, rst_ni)
  `SF_ASSERT(LineGrantOne, $onehot0(line_grant_i), clk_i, rst_ni)
  `SF_ASSERT_NEVER(LineGrantUnasked, (line_grant_i & ~line_valid_o) != '0, clk_i, rst_ni)
  `SF_ASSERT(LinesInRange, count_q <= 2'(Lines), clk_i, rst_ni)
  `SF_ASSERT(BHeld, bvalid_o && !bready_i |=> bvalid_o && $stable(bid_o) && $stable(bresp_o),
             clk_i, rst_ni)
  `SF_COVER(WriteError, head_valid && head_err, clk_i, rst_ni)
  `SF_COVER(StrobeError, w_take && strb_bad && (aw_head.resp == AXI_OKAY), clk_i, rst_ni)
  `SF_COVER(WritesFull, outstanding_q == CountWidth'(Depth), clk_i, rst_ni)

endmodule
