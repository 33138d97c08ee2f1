// Simulation body shared by the ASAP7 fakeregfile macro models, 64 bits wide
module fakeregfile_model #(
    parameter Depth     = 64,
    parameter AddrWidth = 6
) (
    input                      rclk,
    input                      wclk,
    input                      ren_in,
    input      [AddrWidth-1:0] raddr_in,
    output reg [         63:0] rdata_out,
    input                      wen_in,
    input      [AddrWidth-1:0] waddr_in,
    input      [         63:0] wdata_in,
    input      [         63:0] wmask_in
);

  reg [63:0] mem[0:Depth-1];
  integer word;

  // Bits of wmask_in select the bits written. A write with an unknown enable or address may hit
  // any word, so the masked bits of every word become unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < Depth; word = word + 1) mem[word] <= mem[word] ^ (wmask_in & 64'bx);
    end
  end

  // A read of the word written on the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 64'bx;
    end
  end

endmodule
