// Free list on a bitmap with one registered candidate.
// The candidate is held out of the bitmap and stays stable until it is taken, so a request that
// carries it can wait for its handshake. A released index returns to the bitmap at the end of the
// cycle and can be the candidate from the next cycle on.
`include "sf_assert.svh"

module sf_host_free #(
    parameter int unsigned Depth = 128,
    parameter int unsigned IdxWidth = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                alloc_i,
    input  logic                release_valid_i,
    input  logic [IdxWidth-1:0] release_idx_i,
    output logic                cand_valid_o,
    output logic [IdxWidth-1:0] cand_idx_o,
    output logic [   Depth-1:0] free_o
);

  localparam int unsigned FoundWidth = $clog2(Depth);

  logic [Depth-1:0] free_d, free_q;
  logic cand_valid_d, cand_valid_q;
  logic [IdxWidth-1:0] cand_idx_d, cand_idx_q;
  logic                  pick_valid;
  logic [     Depth-1:0] pick_onehot;
  logic [FoundWidth-1:0] pick_idx;
  logic [  IdxWidth-1:0] pick_wide;
  logic                  take;

  // Lowest free index, from the registered bitmap only because the release comes late
  sf_ffs #(
      .N(Depth)
  ) u_first (
      .req_i       (free_q),
      .start_mask_i('0),
      .valid_o     (pick_valid),
      .onehot_o    (pick_onehot),
      .idx_o       (pick_idx)
  );

  // Zero-extended when the caller wants a wider index
  if (IdxWidth > FoundWidth) begin : g_wide
    assign pick_wide = {{(IdxWidth - FoundWidth) {1'b0}}, pick_idx};
  end else begin : g_exact
    assign pick_wide = pick_idx;
  end

  assign take = (alloc_i || !cand_valid_q) && pick_valid;

  always_comb begin
    free_d       = free_q;
    cand_valid_d = cand_valid_q && !alloc_i;
    cand_idx_d   = cand_idx_q;
    if (take) begin
      free_d       = free_d & ~pick_onehot;
      cand_valid_d = 1'b1;
      cand_idx_d   = pick_wide;
    end
    if (release_valid_i) begin
      free_d[release_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      cand_valid_q <= 1'b0;
      cand_idx_q   <= '0;
    end else begin
      free_q       <= free_d;
      cand_valid_q <= cand_valid_d;
      cand_idx_q   <= cand_idx_d;
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_idx_o   = cand_idx_q;
  assign free_o       = free_q;

  `SF_ASSERT_NEVER(AllocWithoutCand, alloc_i && !cand_valid_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(DoubleRelease, release_valid_i && free_q[release_idx_i], clk_i, rst_ni)
  `SF_ASSERT_NEVER(ReleaseCand, release_valid_i && cand_valid_q && (release_idx_i == cand_idx_q),
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(CandInPool, cand_valid_q && free_q[cand_idx_q], clk_i, rst_ni)

endmodule
