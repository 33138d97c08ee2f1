// Demand scrub requests of both groups: recent-line filter, rate cap and queues.
// A request is registered first, then compared with the group's last FilterDepth queued
// lines. It is queued when it misses the filter, the cap window has room and the group's
// queue has room, and dropped otherwise. Group 0 takes the cap first in a cycle with two.
`include "sf_assert.svh"

module sf_ras_demand
  import sf_pkg::*;
  import sf_ras_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [7:0] cap_i,

    // Requests from host reads
    input logic       [NumGroups-1:0] ask_i,
    input dram_addr_t [NumGroups-1:0] addr_i,

    // Queue heads
    output logic       [NumGroups-1:0] valid_o,
    output dram_addr_t [NumGroups-1:0] addr_o,
    input  logic       [NumGroups-1:0] pop_i,

    // Outcome of this cycle's requests
    output logic [NumGroups-1:0] queued_o,
    output logic [NumGroups-1:0] dropped_o
);

  localparam int unsigned FilterIdxWidth = $clog2(FilterDepth);
  localparam int unsigned WindowWidth = 10;

  // Request stage
  logic       [NumGroups-1:0] ask_q;
  dram_addr_t [NumGroups-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_q  <= '0;
      addr_q <= '0;
    end else begin
      ask_q  <= ask_i;
      addr_q <= addr_i;
    end
  end

  // Recent-line filter
  logic       [NumGroups-1:0][   FilterDepth-1:0] filter_valid_q;
  dram_addr_t [NumGroups-1:0][   FilterDepth-1:0] filter_addr_q;
  logic       [NumGroups-1:0][FilterIdxWidth-1:0] filter_next_q;
  logic       [NumGroups-1:0]                     seen;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      seen[g] = 1'b0;
      for (int unsigned i = 0; i < FilterDepth; i++) begin
        seen[g] |= filter_valid_q[g][i] && filter_addr_q[g][i] == addr_q[g];
      end
    end
  end

  // Cap over consecutive windows of 1024 cycles, both groups together
  logic [WindowWidth-1:0] window_q;
  logic [            7:0] spent_q;
  logic [            7:0] spent;
  logic [  NumGroups-1:0] full;
  logic [  NumGroups-1:0] queue;

  always_comb begin
    spent = (window_q == '0) ? '0 : spent_q;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      queue[g] = ask_q[g] && !seen[g] && !full[g] && spent < cap_i;
      if (queue[g]) begin
        spent = spent + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q       <= '0;
      spent_q        <= '0;
      filter_valid_q <= '0;
      filter_addr_q  <= '0;
      filter_next_q  <= '0;
    end else begin
      window_q <= window_q + 1'b1;
      spent_q  <= spent;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (queue[g]) begin
          filter_valid_q[g][filter_next_q[g]] <= 1'b1;
          filter_addr_q[g][filter_next_q[g]]  <= addr_q[g];
          filter_next_q[g]                    <= filter_next_q[g] + 1'b1;
        end
      end
    end
  end

  assign queued_o  = queue;
  assign dropped_o = ask_q & ~queue;

  // Queues
  for (genvar g = 0; g < NumGroups; g++) begin : g_queue
    logic                               empty;
    logic [$clog2(DemandDepth + 1)-1:0] unused_count;

    sf_fifo #(
        .Width($bits(dram_addr_t)),
        .Depth(DemandDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .push_i (queue[g]),
        .data_i (addr_q[g]),
        .pop_i  (pop_i[g]),
        .data_o (addr_o[g]),
        .empty_o(empty),
        .full_o (full[g]),
        .count_o(unused_count)
    );

    assign valid_o[g] = !empty;

    `SF_ASSERT(PopOnlyValid, pop_i[g] |-> valid_o[g], clk_i, rst_ni)
    `SF_ASSERT_NEVER(QueueSeenLine, queue[g] && seen[g], clk_i, rst_ni)
  end

  `SF_ASSERT(CapKept, queue != '0 |-> spent <= cap_i, clk_i, rst_ni)
  `SF_COVER(FilterHit, ask_q[0] && seen[0], clk_i, rst_ni)
  `SF_COVER(CapReached, ask_q != '0 && !seen[0] && spent_q == cap_i && window_q != '0, clk_i,
            rst_ni)
  `SF_COVER(BothQueued, queue == 2'b11, clk_i, rst_ni)

endmodule
