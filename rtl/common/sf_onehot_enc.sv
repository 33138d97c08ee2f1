// One-hot to index encoder, one OR tree per index bit. A wider index than N needs is zero-extended.
module sf_onehot_enc #(
    parameter int unsigned N = 8,
    parameter int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] onehot_i,
    output logic [IdxWidth-1:0] idx_o
);

  function automatic logic [N-1:0] bit_set(input int unsigned position);
    logic [N-1:0] mask;
    for (int unsigned i = 0; i < N; i++) begin
      mask[i] = ((i >> position) & 1) != 0;
    end
    return mask;
  endfunction

  for (genvar b = 0; b < IdxWidth; b++) begin : g_idx
    localparam logic [N-1:0] BitSet = bit_set(b);
    assign idx_o[b] = |(onehot_i & BitSet);
  end

endmodule
