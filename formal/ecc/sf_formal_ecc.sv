// Formal harness of one channel's encoder and decoder: one failed device, or two marked devices
module sf_formal_ecc
  import sf_pkg::*;
  import sf_ecc_pkg::*;
#(
    parameter bit TwoMarks = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                            valid_i,
    input logic       [ChanDataWidth-1:0]                  data_i,
    input line_hash_t                                      hash_i,
    input logic       [  DevIdxWidth-1:0]                  dev_a_i,
    input logic       [  DevIdxWidth-1:0]                  dev_b_i,
    input logic       [ NumCodewords-1:0][SymbolWidth-1:0] error_a_i,
    input logic       [ NumCodewords-1:0][SymbolWidth-1:0] error_b_i
);

  localparam int unsigned Latency = 3;

  // Legal stimulus
  always_comb begin
    if (rst_ni) begin
      assume (dev_a_i < DevIdxWidth'(NumDevices));
      assume (dev_b_i < DevIdxWidth'(NumDevices));
      assume (!TwoMarks || (dev_a_i != dev_b_i));
    end
  end

  // Encode, then corrupt the failed devices in every codeword
  logic      [BurstWidth-1:0] burst;
  burst_cw_t                  sent;
  burst_cw_t                  received;
  mark_t     [           1:0] marks;

  sf_ecc_enc #(
      .Channel(0)
  ) u_enc (
      .data_i (data_i),
      .hash_i (hash_i),
      .burst_o(burst)
  );

  always_comb begin
    sent     = burst_to_cw(burst);
    received = sent;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      received[w][dev_a_i] ^= error_a_i[w];
      if (TwoMarks) received[w][dev_b_i] ^= error_b_i[w];
    end
    marks[0] = '{valid: TwoMarks, dev: dev_a_i};
    marks[1] = '{valid: TwoMarks, dev: dev_b_i};
  end

  logic      [BurstWidth-1:0] decoded;
  chan_dec_t                  status;

  sf_ecc_dec #(
      .Channel(0)
  ) u_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .burst_i (cw_to_burst(received)),
      .hash_i  (hash_i),
      .marks_i (marks),
      .data_o  (decoded),
      .status_o(status)
  );

  // Expected results, delayed by the decoder latency
  logic       [Latency-1:0]                   valid_q;
  chan_data_t [Latency-1:0]                   data_q;
  logic       [Latency-1:0][NumCodewords-1:0] hit_q;
  logic       [Latency-1:0][ DevIdxWidth-1:0] dev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= {data_q[Latency-2:0], data_i};
    dev_q  <= {dev_q[Latency-2:0], dev_a_i};
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      hit_q[0][w] <= !TwoMarks && (error_a_i[w] != '0);
    end
    for (int unsigned s = 1; s < Latency; s++) begin
      hit_q[s] <= hit_q[s-1];
    end
  end

  // Checks
  burst_cw_t   out_cw;
  burst_data_t expected;
  logic        data_ok;
  logic        flags_ok;

  always_comb begin
    out_cw   = burst_to_cw(decoded);
    expected = burst_data_t'(data_q[Latency-1]);
    data_ok  = 1'b1;
    flags_ok = (status.ue == '0) && !status.suspect && (status.corr == hit_q[Latency-1]);
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      if (out_cw[w][DataSymbols-1:0] != expected[w]) data_ok = 1'b0;
      if (hit_q[Latency-1][w] && (status.corr_dev[w] != dev_q[Latency-1])) flags_ok = 1'b0;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  DataCorrected_A :
  assert property (@(posedge clk_i) !rst_ni || !valid_q[Latency-1] || data_ok);
  FlagsCorrect_A :
  assert property (@(posedge clk_i) !rst_ni || !valid_q[Latency-1] || flags_ok);
  Corrected_C :
  cover property (@(posedge clk_i) rst_ni && valid_q[Latency-1] && (status.corr != '0));
`else
  DataCorrected_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[Latency-1] |-> data_ok);
  FlagsCorrect_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[Latency-1] |-> flags_ok);
`endif

endmodule
