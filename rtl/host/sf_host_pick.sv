// Round-robin pick of one request out of many, searching upward from a rotating start
`include "sf_assert.svh"

module sf_host_pick #(
    parameter int unsigned N = 128,
    parameter int unsigned IdxWidth = $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o
);

  localparam int unsigned FoundWidth = $clog2(N);

  logic [         N-1:0] start_q;
  logic [         N-1:0] onehot;
  logic [         N-1:0] above;
  logic [FoundWidth-1:0] first_idx;

  sf_ffs #(
      .N(N)
  ) u_first (
      .req_i       (req_i),
      .start_mask_i(start_q),
      .valid_o     (valid_o),
      .onehot_o    (onehot),
      .idx_o       (first_idx)
  );

  // Zero-extended when the caller wants a wider index
  if (IdxWidth > FoundWidth) begin : g_wide
    assign idx_o = {{(IdxWidth - FoundWidth) {1'b0}}, first_idx};
  end else begin : g_exact
    assign idx_o = first_idx;
  end

  // Everything above the pick starts the next search
  sf_smear #(
      .N(N)
  ) u_above (
      .in_i   (onehot),
      .below_o(above)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '1;
    end else if (advance_i && valid_o) begin
      start_q <= above;
    end
  end

  `SF_ASSERT(PickRequested, !valid_o || req_i[idx_o], clk_i, rst_ni)

endmodule
