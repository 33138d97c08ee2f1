// Random legal stimulus for the decoder harness, so its concurrent assertions run in simulation
module tb_formal_ecc;
  import sf_pkg::*;
  import sf_ecc_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                     valid;
  logic [                ChanDataWidth-1:0] data;
  logic [                  SymbolWidth-1:0] hash;
  logic [                  DevIdxWidth-1:0] dev_a;
  logic [                  DevIdxWidth-1:0] dev_b;
  logic [NumCodewords-1:0][SymbolWidth-1:0] error_a;
  logic [NumCodewords-1:0][SymbolWidth-1:0] error_b;

  for (genvar m = 0; m < 2; m++) begin : g_mode
    sf_formal_ecc #(
        .TwoMarks(m == 1)
    ) u_harness (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .valid_i  (valid),
        .data_i   (data),
        .hash_i   (hash),
        .dev_a_i  (dev_a),
        .dev_b_i  (dev_b),
        .error_a_i(error_a),
        .error_b_i(error_b)
    );
  end

  initial begin
    valid = 1'b0;
    dev_a = 4'd0;
    dev_b = 4'd1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      valid = ($urandom_range(3) != 0);
      for (int unsigned i = 0; i < ChanDataWidth / 32; i++) data[32*i+:32] = $urandom();
      hash  = 8'($urandom());
      dev_a = 4'($urandom_range(NumDevices - 1));
      dev_b = 4'((int'(dev_a) + 1 + $urandom_range(NumDevices - 2)) % NumDevices);
      for (int unsigned w = 0; w < NumCodewords; w++) begin
        error_a[w] = ($urandom_range(3) == 0) ? 8'd0 : 8'($urandom());
        error_b[w] = 8'($urandom());
      end
    end
    $display("PASS tb_formal_ecc (%0d cycles)", Cycles);
    $finish;
  end

endmodule
