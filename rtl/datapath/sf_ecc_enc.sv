// RS(10,8) encoder of one channel: eight codewords, keyed check symbols
module sf_ecc_enc
  import sf_pkg::*;
  import sf_ecc_pkg::*;
  import sf_ecc_tables_pkg::*;
#(
    parameter int Channel = 0
) (
    input  logic       [ChanDataWidth-1:0] data_i,
    input  line_hash_t                     hash_i,
    output logic       [   BurstWidth-1:0] burst_o
);

  burst_data_t data;
  burst_cw_t   cw;

  assign data = burst_data_t'(data_i);

  always_comb begin
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      logic [2*SymbolWidth-1:0] check;
      logic [  SymbolWidth-1:0] key;

      for (int unsigned i = 0; i < 2 * SymbolWidth; i++) begin
        check[i] = ^(CwDataWidth'(data[w]) & CheckRows[i]);
      end
      key                    = mat_mul(KeyRows[Channel], hash_i[w]);

      cw[w][DataSymbols-1:0] = data[w];
      cw[w][DataSymbols]     = check[SymbolWidth-1:0] ^ key;
      cw[w][DataSymbols+1]   = check[2*SymbolWidth-1:SymbolWidth] ^ key;
    end
  end

  assign burst_o = cw_to_burst(cw);

endmodule
