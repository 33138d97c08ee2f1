// Formal harness of the address key: a burst written at one address and read at another
module sf_formal_key
  import sf_pkg::*;
  import sf_ecc_pkg::*;
#(
    parameter int Channel = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           valid_i,
    input logic       [ChanDataWidth-1:0] data_i,
    input dram_addr_t                     written_i,
    input dram_addr_t                     read_i,
    input logic                           mark_valid_i,
    input logic       [  DevIdxWidth-1:0] mark_dev_i
);

  localparam int unsigned Latency = 3;

  // Hash bytes as the interface specification gives them
  function automatic line_hash_t spec_hash(input dram_addr_t addr);
    logic [31:0] word;
    line_hash_t hash;
    word = {addr.rank, addr.bg, addr.bank, addr.row, addr.col};
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      hash[w] = {word[4*w+:4], 4'(w + 1)};
    end
    return hash;
  endfunction

  // Write at one address, read back at the other with up to one mark
  logic       [BurstWidth-1:0] burst;
  mark_t      [           1:0] marks;
  logic       [BurstWidth-1:0] decoded;
  chan_dec_t                   status;
  line_hash_t                  written_hash;
  line_hash_t                  read_hash;
  line_hash_t                  rtl_written_hash;
  line_hash_t                  rtl_read_hash;

  assign written_hash     = spec_hash(written_i);
  assign read_hash        = spec_hash(read_i);
  assign rtl_written_hash = addr_hash(written_i);
  assign rtl_read_hash    = addr_hash(read_i);
  assign marks[0]         = '{valid: mark_valid_i, dev: mark_dev_i};
  assign marks[1]         = '0;

  sf_ecc_enc #(
      .Channel(Channel)
  ) u_enc (
      .data_i (data_i),
      .hash_i (rtl_written_hash),
      .burst_o(burst)
  );

  sf_ecc_dec #(
      .Channel(Channel)
  ) u_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .burst_i (burst),
      .hash_i  (rtl_read_hash),
      .marks_i (marks),
      .data_o  (decoded),
      .status_o(status)
  );

  // Codewords whose hash bytes differ, delayed by the decoder latency
  logic [Latency-1:0]                   valid_q;
  logic [Latency-1:0][NumCodewords-1:0] differ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      differ_q[0][w] <= written_hash[w] != read_hash[w];
    end
    for (int unsigned s = 1; s < Latency; s++) begin
      differ_q[s] <= differ_q[s-1];
    end
  end

  // Checks
  logic hash_ok;
  logic key_ok;

  assign hash_ok = rtl_written_hash == written_hash && rtl_read_hash == read_hash
                && (written_i == read_i || written_hash != read_hash);
  assign key_ok = status.ue == differ_q[Latency-1] && status.suspect == (differ_q[Latency-1] != '0);

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  HashAsSpecified_A :
  assert property (@(posedge clk_i) !rst_ni || hash_ok);
  StaleBurstUe_A :
  assert property (@(posedge clk_i) !rst_ni || !valid_q[Latency-1] || key_ok);
  StaleBurst_C :
  cover property (@(posedge clk_i) rst_ni && valid_q[Latency-1] && status.ue != '0);
`else
  HashAsSpecified_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_ok);
  StaleBurstUe_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[Latency-1] |-> key_ok);
`endif

endmodule
