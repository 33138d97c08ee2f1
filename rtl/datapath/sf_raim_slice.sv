// Data path of sf_raim for a run of codewords of every burst.
// Parity, the parity sum and the rebuild are bitwise per RS codeword, so each slice holds the
// burst bits and line bytes of its own codewords through all three read stages, and sf_raim
// keeps only the control. Codeword w sits in burst bits [80w +: 80] and in line bytes
// [8w +: 8] of each data channel, and the pin rotation of its symbols depends on the absolute w.
`include "sf_assert.svh"

module sf_raim_slice
  import sf_pkg::*;
  import sf_ecc_pkg::*;
#(
    parameter  int unsigned FirstCodeword   = 0,
    parameter  int unsigned Codewords       = NumCodewords,
    localparam int unsigned CwBurstWidth    = BurstWidth / NumCodewords,
    localparam int unsigned SliceBurstWidth = Codewords * CwBurstWidth,
    localparam int unsigned SliceDataWidth  = Codewords * CwDataWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input  logic                                           wr_line_valid_i,
    input  logic [NumDataChannels-1:0][SliceDataWidth-1:0] wr_data_i,
    output logic [    NumChannels-1:0][SliceDataWidth-1:0] enc_data_o,

    // Read side, stage 1
    input  logic                                        dec_valid_i,
    input  logic [NumChannels-1:0][SliceBurstWidth-1:0] dec_data_i,
    output logic [  Codewords-1:0][     NumDevices-1:0] sym_diff_o,
    output logic [  Codewords-1:0]                      wide_o,

    // Stages 2 and 3
    input  logic                                           sum_valid_i,
    input  logic                                           check_valid_i,
    input  logic [NumDataChannels-1:0]                     rebuild_i,
    output logic [NumDataChannels-1:0][SliceDataWidth-1:0] line_o
);

  function automatic logic over_limit(input logic [NumDevices-1:0] mask);
    logic [DevIdxWidth-1:0] count;
    count = '0;
    for (int unsigned d = 0; d < NumDevices; d++) begin
      count += DevIdxWidth'(mask[d]);
    end
    return count > DevIdxWidth'(MaxDiffSymbols);
  endfunction

  // Bit of symbol d, bit j, of the slice's codeword i, at the codeword's absolute position
  function automatic int unsigned slice_bit(input int unsigned i, input int unsigned d,
                                            input int unsigned j);
    return burst_bit(FirstCodeword + i, d, j) - CwBurstWidth * FirstCodeword;
  endfunction

  function automatic codeword_t slice_cw(input logic [SliceBurstWidth-1:0] burst,
                                         input int unsigned i);
    codeword_t cw;
    for (int unsigned d = 0; d < NumDevices; d++) begin
      for (int unsigned j = 0; j < SymbolWidth; j++) begin
        cw[d][j] = burst[slice_bit(i, d, j)];
      end
    end
    return cw;
  endfunction

  function automatic cw_data_t slice_data(input logic [SliceBurstWidth-1:0] burst,
                                          input int unsigned i);
    cw_data_t data;
    for (int unsigned d = 0; d < DataSymbols; d++) begin
      for (int unsigned j = 0; j < SymbolWidth; j++) begin
        data[d][j] = burst[slice_bit(i, d, j)];
      end
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Write side: parity data
  // ---------------------------------------------------------------------------

  logic [NumChannels-1:0][SliceDataWidth-1:0] enc_data_d;
  logic [NumChannels-1:0][SliceDataWidth-1:0] enc_data_q;

  always_comb begin
    enc_data_d[ParityChannel] = '0;
    for (int unsigned k = 0; k < NumDataChannels; k++) begin
      enc_data_d[k] = wr_data_i[k];
      enc_data_d[ParityChannel] ^= wr_data_i[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_line_valid_i) begin
      enc_data_q <= enc_data_d;
    end
  end

  assign enc_data_o = enc_data_q;

  // ---------------------------------------------------------------------------
  // Stage 1: parity sum
  // ---------------------------------------------------------------------------

  logic      [SliceBurstWidth-1:0]                     sum;
  codeword_t [      Codewords-1:0]                     sum_cw;
  logic      [      Codewords-1:0][    NumDevices-1:0] sym_diff_d;
  logic      [      Codewords-1:0]                     wide_d;
  logic      [NumDataChannels-1:0][SliceDataWidth-1:0] line_d;
  logic      [ SliceDataWidth-1:0]                     sum_data_d;

  always_comb begin
    sum = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      sum ^= dec_data_i[c];
    end
    for (int unsigned i = 0; i < Codewords; i++) begin
      sum_cw[i] = slice_cw(sum, i);
      for (int unsigned d = 0; d < NumDevices; d++) begin
        sym_diff_d[i][d] = (sum_cw[i][d] != '0);
      end
      wide_d[i] = over_limit(sym_diff_d[i]);
    end
  end

  // Data symbols in line order, byte 8i + d being symbol d of codeword i
  always_comb begin
    for (int unsigned i = 0; i < Codewords; i++) begin
      for (int unsigned k = 0; k < NumDataChannels; k++) begin
        line_d[k][i*CwDataWidth+:CwDataWidth] = CwDataWidth'(slice_data(dec_data_i[k], i));
      end
      sum_data_d[i*CwDataWidth+:CwDataWidth] = CwDataWidth'(sum_cw[i][DataSymbols-1:0]);
    end
  end

  logic [      Codewords-1:0][    NumDevices-1:0] sym_diff_q;
  logic [      Codewords-1:0]                     wide_q;
  logic [NumDataChannels-1:0][SliceDataWidth-1:0] sum_line_q;
  logic [ SliceDataWidth-1:0]                     sum_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_diff_q <= '0;
      wide_q     <= '0;
    end else if (dec_valid_i) begin
      sym_diff_q <= sym_diff_d;
      wide_q     <= wide_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_i) begin
      sum_line_q <= line_d;
      sum_data_q <= sum_data_d;
    end
  end

  assign sym_diff_o = sym_diff_q;
  assign wide_o     = wide_q;

  // ---------------------------------------------------------------------------
  // Stage 2: hold while sf_raim checks
  // ---------------------------------------------------------------------------

  logic [NumDataChannels-1:0][SliceDataWidth-1:0] check_line_q;
  logic [ SliceDataWidth-1:0]                     check_sum_q;

  always_ff @(posedge clk_i) begin
    if (sum_valid_i) begin
      check_line_q <= sum_line_q;
      check_sum_q  <= sum_data_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rebuild and select
  // ---------------------------------------------------------------------------

  logic [NumDataChannels-1:0][SliceDataWidth-1:0] line_out_d;
  logic [NumDataChannels-1:0][SliceDataWidth-1:0] line_out_q;

  always_comb begin
    for (int unsigned k = 0; k < NumDataChannels; k++) begin
      line_out_d[k] = check_line_q[k] ^ (rebuild_i[k] ? check_sum_q : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_i) begin
      line_out_q <= line_out_d;
    end
  end

  assign line_o = line_out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SF_ASSERT_KNOWN(ValidKnown_A, {wr_line_valid_i, dec_valid_i, sum_valid_i, check_valid_i}, clk_i,
                   rst_ni)
  `SF_ASSERT(OneRebuild_A, !check_valid_i || $onehot0(rebuild_i), clk_i, rst_ni)
  `SF_ASSERT_NEVER(PastLastCodeword_A, FirstCodeword + Codewords > NumCodewords, clk_i, rst_ni)

endmodule
