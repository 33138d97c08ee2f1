// Round-robin pick of one request out of many, searching upward from a rotating pointer
`include "sf_assert.svh"

module sf_host_pick #(
    parameter int unsigned N = 128,
    localparam int unsigned IdxWidth = $clog2(N)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o
);

  logic [IdxWidth-1:0] ptr_q;
  logic [       N-1:0] upper;
  logic                upper_valid;
  logic [IdxWidth-1:0] upper_idx;
  logic                any_valid;
  logic [IdxWidth-1:0] any_idx;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper[i] = req_i[i] && (IdxWidth'(i) >= ptr_q);
    end
  end

  // Two priority encoders, at and above the pointer and over everything
  sf_host_first #(
      .N(N)
  ) u_upper (
      .req_i  (upper),
      .valid_o(upper_valid),
      .idx_o  (upper_idx)
  );

  sf_host_first #(
      .N(N)
  ) u_any (
      .req_i  (req_i),
      .valid_o(any_valid),
      .idx_o  (any_idx)
  );

  assign valid_o = any_valid;
  assign idx_o   = upper_valid ? upper_idx : any_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (advance_i && valid_o) begin
      ptr_q <= idx_o + 1'b1;
    end
  end

  `SF_ASSERT(PickRequested, !valid_o || req_i[idx_o], clk_i, rst_ni)

endmodule
