// Error log FIFO: two entries per cycle at most, every other event counted as lost
`include "sf_assert.svh"

module sf_ras_log
  import sf_pkg::*;
  import sf_ras_pkg::*;
#(
    parameter int unsigned Depth = ErrorLogDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources in priority order; a source may stand for several events, of
    // which only the first has an entry
    input logic       [NumLogSources-1:0]                 push_i,
    input logic       [NumLogSources-1:0][EventWidth-1:0] events_i,
    input log_entry_t [NumLogSources-1:0]                 entry_i,
    input logic                                           pop_i,

    output log_entry_t                     head_o,
    output logic       [LogCountWidth-1:0] count_o,
    output logic       [             15:0] overflow_o,
    output logic                           dropped_o
);

  localparam int unsigned LostWidth = EventWidth + unsigned'($clog2(NumLogSources));
  localparam int unsigned IdxWidth = $clog2(Depth);

  log_entry_t [        Depth-1:0]                 entry_q;
  logic       [     IdxWidth-1:0]                 rd_ptr_q;
  logic       [     IdxWidth-1:0]                 wr_ptr_q;
  logic       [LogCountWidth-1:0]                 count_q;
  logic       [             15:0]                 overflow_q;
  logic                                           dropped_q;

  // Sources are registered first, so the arbitration, the lost-event sum and the entry
  // writes all start from flops
  logic       [NumLogSources-1:0]                 push_q;
  logic       [NumLogSources-1:0][EventWidth-1:0] events_q;
  log_entry_t [NumLogSources-1:0]                 source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q   <= '0;
      events_q <= '0;
    end else begin
      push_q   <= push_i;
      events_q <= events_i;
    end
  end

  always_ff @(posedge clk_i) begin
    source_q <= entry_i;
  end

  logic                           pop;
  logic       [LogCountWidth-1:0] room;
  logic       [              1:0] limit;
  logic       [NumLogSources-1:0] first;
  logic       [NumLogSources-1:0] second;
  logic       [              1:0] pushes;
  logic       [              1:0] accepted;
  logic       [    LostWidth-1:0] offered;
  logic       [    LostWidth-1:0] lost;
  log_entry_t [              1:0] write_entry;
  logic       [             16:0] overflow_sum;

  assign pop   = pop_i && count_q != '0;

  // The entry popped in this cycle makes room only from the next one
  assign room  = LogCountWidth'(Depth) - count_q;
  assign limit = room >= LogCountWidth'(2'd2) ? 2'd2 : 2'(room);

  // The first two sources that push, in priority order, are the candidates. Each source
  // looks only at the pushes below it, so no chain runs across the sources.
  always_comb begin
    for (int unsigned s = 0; s < NumLogSources; s++) begin
      logic [NumLogSources-1:0] below;
      below     = push_q & ~({NumLogSources{1'b1}} << s);
      first[s]  = push_q[s] && below == '0;
      second[s] = push_q[s] && below != '0 && (below & (below - 1'b1)) == '0;
    end
    pushes = first != '0 ? (second != '0 ? 2'd2 : 2'd1) : 2'd0;
    accepted = (pushes < limit) ? pushes : limit;

    write_entry = '0;
    for (int unsigned s = 0; s < NumLogSources; s++) begin
      if (first[s]) write_entry[0] |= source_q[s];
      if (second[s]) write_entry[1] |= source_q[s];
    end
  end

  // Every event offered is lost except the accepted entries. The sum is an adder tree.
  logic [15:0][LostWidth-1:0] leaf;
  logic [ 7:0][LostWidth-1:0] level1;
  logic [ 3:0][LostWidth-1:0] level2;
  logic [ 1:0][LostWidth-1:0] level3;

  always_comb begin
    leaf = '0;
    for (int unsigned s = 0; s < NumLogSources; s++) begin
      leaf[s] = push_q[s] ? LostWidth'(events_q[s]) : '0;
    end
    for (int unsigned i = 0; i < 8; i++) level1[i] = leaf[2*i] + leaf[2*i+1];
    for (int unsigned i = 0; i < 4; i++) level2[i] = level1[2*i] + level1[2*i+1];
    for (int unsigned i = 0; i < 2; i++) level3[i] = level2[2*i] + level2[2*i+1];
    offered = level3[0] + level3[1];
    lost    = offered - LostWidth'(accepted);
  end

  assign overflow_sum = {1'b0, overflow_q} + 17'(lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      count_q    <= '0;
      overflow_q <= '0;
      dropped_q  <= 1'b0;
    end else begin
      rd_ptr_q   <= rd_ptr_q + IdxWidth'(pop);
      wr_ptr_q   <= wr_ptr_q + IdxWidth'(accepted);
      count_q    <= count_q + LogCountWidth'(accepted) - LogCountWidth'(pop);
      dropped_q  <= lost != '0;
      overflow_q <= overflow_sum[16] ? '1 : overflow_sum[15:0];
    end
  end

  // Entries are data and need no reset
  always_ff @(posedge clk_i) begin
    if (accepted != '0) begin
      entry_q[wr_ptr_q] <= write_entry[0];
    end
    if (accepted == 2'd2) begin
      entry_q[wr_ptr_q+1'b1] <= write_entry[1];
    end
  end

  assign head_o     = entry_q[rd_ptr_q];
  assign count_o    = count_q;
  assign overflow_o = overflow_q;
  assign dropped_o  = dropped_q;

  `SF_ASSERT(CountInRange, count_q <= LogCountWidth'(Depth), clk_i, rst_ni)
  `SF_ASSERT(PointersAgree, wr_ptr_q == rd_ptr_q + count_q[IdxWidth-1:0], clk_i, rst_ni)
  `SF_ASSERT(EventCounted, push_i[0] |-> events_i[0] != '0, clk_i, rst_ni)
  `SF_COVER(LogFull, count_q == LogCountWidth'(Depth), clk_i, rst_ni)
  `SF_COVER(TwoPushes, accepted == 2'd2, clk_i, rst_ni)
  `SF_COVER(ThirdLost, accepted == 2'd2 && lost != '0, clk_i, rst_ni)
  `SF_ASSERT(AcceptedWithinRoom, LogCountWidth'(accepted) <= room, clk_i, rst_ni)

endmodule
