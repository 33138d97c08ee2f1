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

  // Last coordinate of each field, from the population
  walk_pos_t last_q;
  walk_pos_t pos_q;
  logic [15:0] timer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q.bg <= ~({BgWidth{1'b1}} << pop_cfg_i.bg_log2);
      last_q.bank <= ~({BankWidth{1'b1}} << pop_cfg_i.bank_log2);
      last_q.col <= '1;
      last_q.row <= ~({RowWidth{1'b1}} << pop_cfg_i.row_bits);
      last_q.rank <= {
        pop_cfg_i.two_dimms && pop_cfg_i.two_ranks, pop_cfg_i.two_dimms || pop_cfg_i.two_ranks
      };
    end
  end

  // Next line, bank group fastest
  logic      wrap_bg;
  logic      wrap_bank;
  logic      wrap_col;
  logic      wrap_row;
  logic      wrap_rank;
  walk_pos_t next_pos;

  always_comb begin
    wrap_bg     = pos_q.bg >= last_q.bg;
    wrap_bank   = wrap_bg && pos_q.bank >= last_q.bank;
    wrap_col    = wrap_bank && pos_q.col >= last_q.col;
    wrap_row    = wrap_col && pos_q.row >= last_q.row;
    wrap_rank   = wrap_row && pos_q.rank >= last_q.rank;

    next_pos    = pos_q;
    next_pos.bg = wrap_bg ? '0 : pos_q.bg + 1'b1;
    if (wrap_bg) next_pos.bank = wrap_bank ? '0 : pos_q.bank + 1'b1;
    if (wrap_bank) next_pos.col = wrap_col ? '0 : pos_q.col + 1'b1;
    if (wrap_col) next_pos.row = wrap_row ? '0 : pos_q.row + 1'b1;
    if (wrap_row) next_pos.rank = wrap_rank ? '0 : pos_q.rank + 1'b1;
  end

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
  assign last_o      = wrap_rank;
  assign addr_o.rank = pos_q.rank;
  assign addr_o.bg   = pos_q.bg;
  assign addr_o.bank = pos_q.bank;
  assign addr_o.row  = pos_q.row;
  assign addr_o.col  = pos_q.col;

  `SF_ASSERT(TakeOnlyOffered, take_i |-> offer_o, clk_i, rst_ni)
  `SF_ASSERT_NEVER(RestartAndTake, restart_i && take_i, clk_i, rst_ni)
  `SF_COVER(Wrapped, take_i && wrap_rank, clk_i, rst_ni)

endmodule
