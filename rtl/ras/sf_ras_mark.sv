// Mark table: two marks per (group, rank, channel), taken by device buckets or written by firmware
`include "sf_assert.svh"

module sf_ras_mark
  import sf_pkg::*;
  import sf_ras_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic auto_mark_i,

    // Device buckets at threshold
    input logic [NumGroups-1:0][NumChannels-1:0]      over_i,
    input logic [NumGroups-1:0][  RankWidth-1:0]      over_rank_i,
    input logic [NumGroups-1:0][NumChannels-1:0][3:0] over_dev_i,

    // Firmware write of one mark set, and channels that lose their marks
    input logic                     write_i,
    input logic  [MarkIdxWidth-1:0] write_index_i,
    input mark_t [             1:0] write_marks_i,
    input logic  [ NumChannels-1:0] clear_i,

    // Index (group * MaxRanks + rank) * NumChannels + channel
    output mark_t [NumMarkSets-1:0][1:0] marks_o,

    // Both marks in use when a bucket reached its threshold
    output logic [NumGroups-1:0][NumChannels-1:0] full_o,

    // Marks taken in this cycle: how many, and the first one
    output logic                  taken_o,
    output logic [EventWidth-1:0] taken_count_o,
    output logic                  taken_group_o,
    output logic [           2:0] taken_chan_o,
    output logic [           3:0] taken_dev_o,
    output logic [ RankWidth-1:0] taken_rank_o
);

  mark_t [NumMarkSets-1:0][1:0] mark_q, mark_d;

  always_comb begin
    mark_d        = mark_q;
    full_o        = '0;
    taken_o       = 1'b0;
    taken_count_o = '0;
    taken_group_o = 1'b0;
    taken_chan_o  = '0;
    taken_dev_o   = '0;
    taken_rank_o  = '0;

    // Buckets take a free mark, or become a channel event when both are used
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        for (int unsigned r = 0; r < MaxRanks; r++) begin
          if (auto_mark_i && over_i[g][c] && over_rank_i[g] == RankWidth'(r)) begin
            if (!mark_q[(g*MaxRanks+r)*NumChannels+c][0].valid) begin
              mark_d[(g*MaxRanks+r)*NumChannels+c][0] = '{valid: 1'b1, dev: over_dev_i[g][c]};
            end else if (!mark_q[(g*MaxRanks+r)*NumChannels+c][1].valid) begin
              mark_d[(g*MaxRanks+r)*NumChannels+c][1] = '{valid: 1'b1, dev: over_dev_i[g][c]};
            end else begin
              full_o[g][c] = 1'b1;
            end
            taken_count_o = taken_count_o + EventWidth'(!full_o[g][c]);
            if (!full_o[g][c] && !taken_o) begin
              taken_o       = 1'b1;
              taken_group_o = 1'(g);
              taken_chan_o  = 3'(c);
              taken_dev_o   = over_dev_i[g][c];
              taken_rank_o  = RankWidth'(r);
            end
          end
        end
      end
    end

    // Firmware wins over a bucket on the same set, and isolation clears both
    for (int unsigned i = 0; i < NumMarkSets; i++) begin
      if (write_i && write_index_i == MarkIdxWidth'(i)) begin
        mark_d[i] = write_marks_i;
      end
      if (clear_i[i%NumChannels]) begin
        mark_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= mark_d;
    end
  end

  assign marks_o = mark_q;

  `SF_ASSERT(WriteInRange, write_i |-> write_index_i < MarkIdxWidth'(NumMarkSets), clk_i, rst_ni)
  `SF_COVER(MarkTaken, taken_o, clk_i, rst_ni)
  `SF_COVER(MarksFull, full_o != '0, clk_i, rst_ni)

endmodule
