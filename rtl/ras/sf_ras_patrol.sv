// Patrol position and interval timer of one group
`include "sf_assert.svh"

module sf_ras_patrol
  import sf_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input pop_cfg_t        pop_cfg_i,
    input logic     [15:0] interval_i,

    // Position back to the first line
    input logic restart_i,

    // Step offered, taken into the request register, accepted by the port
    input  logic       enable_i,
    output logic       offer_o,
    output dram_addr_t addr_o,
    output logic       last_o,
    input  logic       take_i,
    input  logic       accept_i
);

  // Used coordinate bits, from the population
  walk_pos_t used_q;
  walk_pos_t pos_q;
  logic [15:0] timer_q;
  walk_pos_t next_pos;
  logic last_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= walk_used(pop_cfg_i);
    end
  end

  // Next line, bank group fastest
  assign next_pos  = walk_next(pos_q, used_q);
  assign last_line = walk_last(pos_q, used_q);

  // The interval runs from the acceptance of the previous step. In the cycle of an
  // acceptance the timer still holds the old count, so only an interval of one is due then.
  logic due;

  assign due = accept_i ? (interval_i <= 16'd1) : (timer_q >= interval_i - 16'd1 || interval_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      timer_q <= '0;
    end else begin
      if (restart_i) begin
        pos_q <= '0;
      end else if (take_i) begin
        pos_q <= next_pos;
      end

      if (accept_i) begin
        timer_q <= 16'd1;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  assign offer_o     = enable_i && due && !restart_i;
  assign last_o      = last_line;
  assign addr_o.rank = pos_q.rank;
  assign addr_o.bg   = pos_q.bg;
  assign addr_o.bank = pos_q.bank;
  assign addr_o.row  = pos_q.row;
  assign addr_o.col  = pos_q.col;

  `SF_ASSERT(TakeOnlyOffered, take_i |-> offer_o, clk_i, rst_ni)
  `SF_ASSERT_NEVER(RestartAndTake, restart_i && take_i, clk_i, rst_ni)
  `SF_COVER(Wrapped, take_i && last_line, clk_i, rst_ni)

endmodule
