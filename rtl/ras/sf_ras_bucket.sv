// Leaky buckets of the devices of one group.
// Each channel has a bank of 40 buckets (rank x device). A correction adds one
// to its device's bucket, and a bucket that reaches the threshold is emptied
// and reported once. A sweep that visits one bucket per bank and cycle takes
// one count away, so every bucket leaks one count per sweep.
`include "sf_assert.svh"

module sf_ras_bucket
  import sf_pkg::*;
  import sf_ras_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Corrections of this cycle, one per channel at most
    input logic [NumChannels-1:0]      hit_i,
    input logic [  RankWidth-1:0]      rank_i,
    input logic [NumChannels-1:0][3:0] dev_i,
    input logic [           15:0]      threshold_i,

    // Leak sweep, shared by every bank
    input logic                      leak_i,
    input logic [BucketIdxWidth-1:0] leak_index_i,

    // A bucket reached the threshold
    output logic [NumChannels-1:0]      over_o,
    output logic [  RankWidth-1:0]      over_rank_o,
    output logic [NumChannels-1:0][3:0] over_dev_o
);

  logic [NumChannels-1:0][BucketsPerChan-1:0][15:0] bucket_q, bucket_d;
  logic [NumChannels-1:0] over_q, over_d;
  logic [  RankWidth-1:0]                     over_rank_q;
  logic [NumChannels-1:0][               3:0] over_dev_q;

  logic [NumChannels-1:0][BucketIdxWidth-1:0] index;
  logic [NumChannels-1:0][              15:0] level;
  logic [NumChannels-1:0][              15:0] raised;
  logic [NumChannels-1:0][              15:0] leaking;
  logic [NumChannels-1:0]                     at_threshold;
  logic [NumChannels-1:0]                     leak_meets_hit;
  logic [           15:0]                     below_q;
  logic                                       armed_q;

  always_comb begin
    bucket_d = bucket_q;
    over_d   = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      // rank * 10 + device
      index[c]   = BucketIdxWidth'({rank_i, 3'b000}) + BucketIdxWidth'({rank_i, 1'b0})
                 + BucketIdxWidth'(dev_i[c]);
      level[c] = bucket_q[c][index[c]];
      raised[c] = (level[c] == '1) ? level[c] : level[c] + 1'b1;

      // The increment and the threshold compare run side by side: one more count reaches
      // the threshold exactly when the level is at least the registered threshold minus one
      at_threshold[c] = armed_q && level[c] >= below_q;
      leaking[c] = bucket_q[c][leak_index_i];
      leak_meets_hit[c] = leak_i && hit_i[c] && leak_index_i == index[c];

      // A leak that meets a hit on the same bucket is skipped
      if (leak_i && leaking[c] != '0 && !leak_meets_hit[c]) begin
        bucket_d[c][leak_index_i] = leaking[c] - 1'b1;
      end
      if (hit_i[c]) begin
        if (at_threshold[c]) begin
          bucket_d[c][index[c]] = '0;
          over_d[c]             = 1'b1;
        end else begin
          bucket_d[c][index[c]] = raised[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_q    <= '0;
      over_q      <= '0;
      over_rank_q <= '0;
      over_dev_q  <= '0;
      below_q     <= '0;
      armed_q     <= 1'b0;
    end else begin
      below_q     <= threshold_i - 1'b1;
      armed_q     <= threshold_i != '0;
      bucket_q    <= bucket_d;
      over_q      <= over_d;
      over_rank_q <= rank_i;
      over_dev_q  <= dev_i;
    end
  end

  assign over_o      = over_q;
  assign over_rank_o = over_rank_q;
  assign over_dev_o  = over_dev_q;

  for (genvar c = 0; c < NumChannels; c++) begin : g_assert
    `SF_ASSERT(IndexInRange, hit_i[c] |-> index[c] < BucketIdxWidth'(BucketsPerChan), clk_i, rst_ni)
    `SF_ASSERT(LeakIndexInRange, leak_i |-> leak_index_i < BucketIdxWidth'(BucketsPerChan), clk_i,
               rst_ni)
  end
  `SF_COVER(BucketOver, over_q != '0, clk_i, rst_ni)
  `SF_COVER(LeakMeetsHit, leak_meets_hit != '0, clk_i, rst_ni)

endmodule
