// Random legal stimulus for the decoder and key harnesses, so their assertions run in simulation
module tb_formal_ecc;
  import sf_pkg::*;
  import sf_ecc_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                             valid;
  logic        [ChanDataWidth-1:0]                  data;
  line_hash_t                                       hash;
  logic        [  DevIdxWidth-1:0]                  dev_a;
  logic        [  DevIdxWidth-1:0]                  dev_b;
  logic        [ NumCodewords-1:0][SymbolWidth-1:0] error_a;
  logic        [ NumCodewords-1:0][SymbolWidth-1:0] error_b;
  dram_addr_t                                       written;
  dram_addr_t                                       read;
  logic                                             mark_valid;
  int unsigned                                      neighbour;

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

  for (genvar c = 0; c < NumChannels; c++) begin : g_key
    sf_formal_key #(
        .Channel(c)
    ) u_key (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .valid_i     (valid),
        .data_i      (data),
        .written_i   (written),
        .read_i      (read),
        .mark_valid_i(mark_valid),
        .mark_dev_i  (dev_a)
    );
  end

  initial begin
    valid = 1'b0;
    dev_a = 4'd0;
    dev_b = 4'd1;
    written = '0;
    read = '0;
    mark_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      valid = ($urandom_range(3) != 0);
      for (int unsigned i = 0; i < ChanDataWidth / 32; i++) data[32*i+:32] = $urandom();
      hash  = {$urandom(), $urandom()};
      dev_a = 4'($urandom_range(NumDevices - 1));
      dev_b = 4'((int'(dev_a) + 1 + $urandom_range(NumDevices - 2)) % NumDevices);
      for (int unsigned w = 0; w < NumCodewords; w++) begin
        error_a[w] = ($urandom_range(3) == 0) ? 8'd0 : 8'($urandom());
        error_b[w] = 8'($urandom());
      end

      // Read at the same line, a neighbour in one coordinate, or anywhere
      written    = dram_addr_t'($urandom());
      read       = written;
      mark_valid = 1'($urandom_range(1));
      neighbour  = $urandom_range(6);
      case (neighbour)
        0: ;
        1: read.col = written.col ^ 7'd1;
        2: read.bank = written.bank + 1'b1;
        3: read.bg = written.bg + 1'b1;
        4: read.row = written.row + 1'b1;
        5: read.rank = written.rank + 1'b1;
        default: read = dram_addr_t'($urandom());
      endcase
    end
    $display("PASS tb_formal_ecc (%0d cycles)", Cycles);
    $finish;
  end

endmodule
