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

  localparam int unsigned NumBuckets = NumGroups * NumChannels;
  localparam int unsigned GroupCountWidth = $clog2(NumChannels + 1);

  mark_t [NumMarkSets-1:0][1:0] mark_q, mark_d;

  // Mark set of each bucket at its rank, and whether it takes a mark. Every bucket is
  // decided on its own and the first one is found without a chain, to keep the path from
  // the buckets to the log and the interrupt short.
  mark_t [ NumGroups-1:0][    NumChannels-1:0][1:0] current;
  logic  [NumBuckets-1:0]                           take;
  logic  [NumBuckets-1:0]                           first;
  logic  [ NumGroups-1:0][GroupCountWidth-1:0]      group_count;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        current[g][c] = '0;
        for (int unsigned r = 0; r < MaxRanks; r++) begin
          if (over_rank_i[g] == RankWidth'(r)) begin
            current[g][c] = mark_q[(g*MaxRanks+r)*NumChannels+c];
          end
        end
        full_o[g][c] = auto_mark_i && over_i[g][c] && current[g][c][0].valid
                    && current[g][c][1].valid;
        take[g*NumChannels+c] = auto_mark_i && over_i[g][c]
                             && !(current[g][c][0].valid && current[g][c][1].valid);
      end
    end

    for (int unsigned i = 0; i < NumBuckets; i++) begin
      first[i] = take[i] && (take & ~({NumBuckets{1'b1}} << i)) == '0;
    end

    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_count[g] = '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        group_count[g] += GroupCountWidth'(take[g*NumChannels+c]);
      end
    end
  end

  // First mark taken, for the log
  always_comb begin
    taken_o       = take != '0;
    taken_count_o = '0;
    taken_group_o = 1'b0;
    taken_chan_o  = '0;
    taken_dev_o   = '0;
    taken_rank_o  = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      taken_count_o += EventWidth'(group_count[g]);
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (first[g*NumChannels+c]) begin
          taken_group_o |= 1'(g);
          taken_chan_o |= 3'(c);
          taken_dev_o |= over_dev_i[g][c];
          taken_rank_o |= over_rank_i[g];
        end
      end
    end
  end

  // A bucket takes the first free mark of its set. Firmware wins over a bucket on the
  // same set, and isolation clears both.
  always_comb begin
    mark_d = mark_q;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        for (int unsigned r = 0; r < MaxRanks; r++) begin
          if (take[g*NumChannels+c] && over_rank_i[g] == RankWidth'(r)) begin
            if (!current[g][c][0].valid) begin
              mark_d[(g*MaxRanks+r)*NumChannels+c][0] = '{valid: 1'b1, dev: over_dev_i[g][c]};
            end else begin
              mark_d[(g*MaxRanks+r)*NumChannels+c][1] = '{valid: 1'b1, dev: over_dev_i[g][c]};
            end
          end
        end
      end
    end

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
  `SF_ASSERT(FirstOneHot, $onehot0(first), clk_i, rst_ni)
  `SF_COVER(MarkTaken, taken_o, clk_i, rst_ni)
  `SF_COVER(MarksFull, full_o != '0, clk_i, rst_ni)

endmodule
