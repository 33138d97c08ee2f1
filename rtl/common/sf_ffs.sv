// Find-first-set with a rotating start, built on log-depth prefix ORs.
// With start_mask_i tied to zero it is a plain lowest-bit search and the masked half is dropped.
module sf_ffs #(
    parameter int unsigned N = 8,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] req_i,
    input  logic [       N-1:0] start_mask_i,
    output logic                valid_o,
    output logic [       N-1:0] onehot_o,
    output logic [IdxWidth-1:0] idx_o
);

  function automatic logic [N-1:0] lowest(input logic [N-1:0] req);
    logic [N-1:0] below;
    below = req << 1;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return req & ~below;
  endfunction

  logic [N-1:0] upper;
  logic [N-1:0] upper_first;
  logic [N-1:0] any_first;

  assign upper       = req_i & start_mask_i;
  assign upper_first = lowest(upper);
  assign any_first   = lowest(req_i);
  assign valid_o     = |req_i;
  assign onehot_o    = (|upper) ? upper_first : any_first;

  // Encode as one OR tree per index bit
  function automatic logic [N-1:0] bit_set(input int unsigned position);
    logic [N-1:0] mask;
    for (int unsigned i = 0; i < N; i++) begin
      mask[i] = ((i >> position) & 1) != 0;
    end
    return mask;
  endfunction

  for (genvar b = 0; b < IdxWidth; b++) begin : g_idx
    localparam logic [N-1:0] BitSet = bit_set(b);
    assign idx_o[b] = |(onehot_o & BitSet);
  end

endmodule
