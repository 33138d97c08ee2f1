// R channel of one port: a landing register and a three-line output stage.
// A read moved out of the return queue lands one cycle later, with its line taken from the
// return buffer read data of its group, and leaves as beats. A line that lands on an empty output
// stage is offered on R in its landing cycle, straight from the buffer. Credits count moved lines
// until their last beat and come back a cycle after it. We hold three lines rather than two so
// that this late return still leaves a port room to lose read-out arbitration without a bubble.
`include "sf_assert.svh"

module sf_host_rd_out
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned IdWidth = AxiIdWidthDflt
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                         move_i,
    input  logic      [TableIdxWidth-1:0]                move_entry_i,
    input  logic                                         move_group_i,
    input  logic                                         move_err_i,
    input  axi_resp_e                                    move_resp_i,
    input  logic      [     LenWidth-1:0]                move_len_i,
    input  logic      [      IdWidth-1:0]                move_id_i,
    output logic                                         credit_o,
    input  logic      [    NumGroups-1:0][LineWidth-1:0] rrb_rd_data_i,

    output logic                    rvalid_o,
    input  logic                    rready_i,
    output logic [     IdWidth-1:0] rid_o,
    output logic [AxiDataWidth-1:0] rdata_o,
    output logic [             1:0] rresp_o,
    output logic                    rlast_o,

    output logic                     free_valid_o,
    output logic [TableIdxWidth-1:0] free_entry_o
);

  localparam int unsigned Lines = 3;
  localparam int unsigned PtrWidth = $clog2(Lines);
  localparam int unsigned CountWidth = $clog2(Lines + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic ptr_t ptr_next(input ptr_t ptr);
    return (ptr == ptr_t'(Lines - 1)) ? '0 : ptr + 1'b1;
  endfunction

  typedef struct packed {
    logic [LineWidth-1:0]     data;
    logic [IdWidth-1:0]       id;
    axi_resp_e                resp;
    logic [LenWidth-1:0]      len;
    logic [TableIdxWidth-1:0] entry;
  } line_t;

  // Landing
  logic                          land_valid_q;
  logic      [TableIdxWidth-1:0] land_entry_q;
  logic                          land_group_q;
  logic                          land_err_q;
  axi_resp_e                     land_resp_q;
  logic      [     LenWidth-1:0] land_len_q;
  logic      [      IdWidth-1:0] land_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= move_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_i) begin
      land_entry_q <= move_entry_i;
      land_group_q <= move_group_i;
      land_err_q   <= move_err_i;
      land_resp_q  <= move_resp_i;
      land_len_q   <= move_len_i;
      land_id_q    <= move_id_i;
    end
  end

  line_t land_line;

  assign land_line.data  = land_err_q ? '0 : rrb_rd_data_i[land_group_q];
  assign land_line.id    = land_id_q;
  assign land_line.resp  = land_resp_q;
  assign land_line.len   = land_len_q;
  assign land_line.entry = land_entry_q;

  // Output stage
  line_t  [   Lines-1:0] line_q;
  line_t                 head;
  ptr_t                  rd_ptr_q;
  ptr_t                  wr_ptr_q;
  count_t                count_q;
  count_t                credits_q;
  logic   [LenWidth-1:0] beat_q;
  logic                  beat_done;
  logic                  pop;

  assign head      = (count_q == '0) ? land_line : line_q[rd_ptr_q];
  assign rvalid_o  = (count_q != '0) || land_valid_q;
  assign beat_done = rvalid_o && rready_i;
  assign pop       = beat_done && (beat_q == head.len);
  assign credit_o  = credits_q < count_t'(Lines);

  // The landing line is stored even when its first beat goes out at once
  always_ff @(posedge clk_i) begin
    if (land_valid_q) begin
      line_q[wr_ptr_q] <= land_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q  <= '0;
      wr_ptr_q  <= '0;
      count_q   <= '0;
      credits_q <= '0;
      beat_q    <= '0;
    end else begin
      if (land_valid_q) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
        beat_q   <= '0;
      end else if (beat_done) begin
        beat_q <= beat_q + 1'b1;
      end
      count_q   <= count_q + count_t'(land_valid_q) - count_t'(pop);
      credits_q <= credits_q + count_t'(move_i) - count_t'(pop);
    end
  end

  // Beat 0 carries line bytes 0 to 127
  assign rid_o = rvalid_o ? head.id : '0;
  assign rresp_o = rvalid_o ? head.resp : AXI_OKAY;
  assign rlast_o = rvalid_o && (beat_q == head.len);
  assign rdata_o = beat_q[0] ? head.data[LineWidth-1:AxiDataWidth] : head.data[AxiDataWidth-1:0];

  assign free_valid_o = pop;
  assign free_entry_o = head.entry;

  `SF_ASSERT_NEVER(MoveWithoutCredit, move_i && !credit_o, clk_i, rst_ni)
  `SF_ASSERT(CountInRange, count_q <= credits_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(LandOnFull, land_valid_q && (count_q == count_t'(Lines)) && !pop, clk_i, rst_ni)
  `SF_ASSERT(RHeld, rvalid_o && !rready_i |=> rvalid_o && $stable(rid_o) && $stable(rdata_o)
                    && $stable(rresp_o) && $stable(rlast_o), clk_i, rst_ni)
  `SF_ASSERT_KNOWN(RValidKnown, rvalid_o, clk_i, rst_ni)
  `SF_ASSERT_NEVER(BeatBeforeLanding, (count_q == '0) && (beat_q != '0), clk_i, rst_ni)
  `SF_COVER(BackToBackLines, pop && land_valid_q, clk_i, rst_ni)
  `SF_COVER(BeatOnLanding, (count_q == '0) && land_valid_q && rready_i, clk_i, rst_ni)

endmodule
