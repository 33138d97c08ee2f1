// Simulation model of the ASAP7 fakeram_256x64 macro for gate-level runs
module fakeram_256x64 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 7:0] addr_in,
    input      [63:0] wd_in,
    output reg [63:0] rd_out
);

  reg [63:0] mem[0:255];
  integer word;

  // A write with an unknown enable or address may hit any word, so every word becomes unknown.
  // A read returns the word before a write in the same cycle, and a write leaves rd_out alone.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < 256; word = word + 1) mem[word] <= 64'bx;
    end

    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= 64'bx;
    end
  end

endmodule
