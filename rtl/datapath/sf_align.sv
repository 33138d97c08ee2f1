// Per-channel read deskew into one stripe.
// Every RD or MRR leaves a record in an issue-ordered queue of 64, and each channel files its
// bursts under the record index they belong to. The issue stage retires reads in the same order,
// so the retired records are always the oldest ones. The oldest record leaves once it has retired
// and all its expected channels have data, or once retired and past its deadline with the late
// channels marked missing. Leaving records read all five burst buffers at their index, so a stripe
// needs one read per cycle.
`include "sf_assert.svh"

module sf_align
  import sf_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input phy_cfg_t                      phy_cfg_i,
    input chan_state_e [NumChannels-1:0] chan_state_i,

    input  logic    exp_valid_i,
    input  exp_rd_t exp_i,
    input  logic    retire_i,
    output logic    retired_o,
    input  logic    flush_i,

    input logic [NumChannels-1:0]                 phy_rddata_valid_i,
    input logic [NumChannels-1:0][BurstWidth-1:0] phy_rddata_i,

    output logic                                           stripe_valid_o,
    output stripe_meta_t                                   stripe_meta_o,
    output logic         [NumChannels-1:0][BurstWidth-1:0] stripe_data_o,

    output logic                        mrr_valid_o,
    output logic [NumChannels-1:0][7:0] mrr_data_o,
    output logic [NumChannels-1:0]      orphan_o,
    output logic                        idle_o
);

  // A read lives at most 64 cycles, one more than the largest alert_window or rd_lat_max
  localparam int unsigned RecordDepth = 64;
  localparam int unsigned RecordIdxWidth = $clog2(RecordDepth);
  localparam int unsigned StampWidth = 8;

  typedef struct packed {
    exp_rd_t               exp;
    logic [StampWidth-1:0] stamp;
  } record_t;

  // Kills reach us through the expect mask of each record, and the write and retry settings
  // belong to the issue stage
  logic unused_inputs;
  assign unused_inputs = ^{chan_state_i, phy_cfg_i.wrdata_lat, phy_cfg_i.retry_limit,
                           phy_cfg_i.alert_window, phy_cfg_i.ca_window};

  // Cycle stamp
  logic [StampWidth-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // A retired read whose data is not all in by rd_lat_max after issue leaves without it
  logic [StampWidth-1:0] deadline_age;

  assign deadline_age = StampWidth'(phy_cfg_i.rd_lat_max) + 1'b1;

  // Record queue
  record_t [   RecordDepth-1:0]                  record_q;
  logic    [   RecordDepth-1:0][NumChannels-1:0] got_q;
  logic    [   RecordDepth-1:0][NumChannels-1:0] got_d;
  logic    [RecordIdxWidth-1:0]                  head_q;
  logic    [RecordIdxWidth-1:0]                  tail_q;
  logic    [  RecordIdxWidth:0]                  count_q;
  logic    [  RecordIdxWidth:0]                  retired_q;
  logic                                          push;
  logic                                          full;
  logic                                          empty;

  assign push  = exp_valid_i && !flush_i;
  assign full  = (count_q == (RecordIdxWidth + 1)'(RecordDepth));
  assign empty = (count_q == '0);

  // Channels
  logic [NumChannels-1:0]                     match;
  logic [NumChannels-1:0][RecordIdxWidth-1:0] match_idx;
  logic [NumChannels-1:0]                     orphan;
  logic [NumChannels-1:0][    BurstWidth-1:0] buffer_data;
  logic                                       release_head;

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    sf_align_chan #(
        .RecordDepth(RecordDepth),
        .StampWidth (StampWidth)
    ) u_chan (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush_i),
        .now_i         (now_q),
        .rd_lat_max_i  (phy_cfg_i.rd_lat_max),
        .expect_i      (push && exp_i.expect_mask[c]),
        .expect_idx_i  (tail_q),
        .rddata_valid_i(phy_rddata_valid_i[c]),
        .rddata_i      (phy_rddata_i[c]),
        .match_o       (match[c]),
        .match_idx_o   (match_idx[c]),
        .orphan_o      (orphan[c]),
        .rd_en_i       (release_head),
        .rd_idx_i      (head_q),
        .rd_data_o     (buffer_data[c])
    );
  end

  // Head of the queue
  record_t                   head;
  logic    [NumChannels-1:0] head_got;
  logic    [ StampWidth-1:0] head_age;
  logic                      head_complete;
  logic                      head_retired;

  assign head          = record_q[head_q];
  assign head_got      = got_q[head_q] & head.exp.expect_mask;
  assign head_age      = now_q - head.stamp;
  assign head_complete = (head_got == head.exp.expect_mask);
  // The retirement of the head can come in the cycle its data completes, so it is bypassed
  assign head_retired  = (retired_q != '0) || retire_i;

  always_comb begin
    release_head = 1'b0;
    if (!empty && !flush_i && head_retired) begin
      if (head_complete || (head_age >= deadline_age)) begin
        release_head = 1'b1;
      end
    end
  end

  // Data arrival marks; a pushed record starts with none
  always_comb begin
    got_d = got_q;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (match[c]) begin
        got_d[match_idx[c]][c] = 1'b1;
      end
    end
    if (push) begin
      got_d[tail_q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      retired_q <= '0;
      got_q     <= '0;
    end else if (flush_i) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      retired_q <= '0;
      got_q     <= '0;
    end else begin
      got_q <= got_d;
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_head) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (RecordIdxWidth + 1)'(push) - (RecordIdxWidth + 1)'(release_head);
      retired_q <= retired_q + (RecordIdxWidth + 1)'(retire_i)
                 - (RecordIdxWidth + 1)'(release_head);
    end
  end

  // Record payload is qualified by the queue pointers
  always_ff @(posedge clk_i) begin
    if (push) begin
      record_q[tail_q] <= '{exp: exp_i, stamp: now_q};
    end
  end

  // Output stage, aligned with the buffer read data
  logic                           out_valid_q;
  logic                           out_mrr_q;
  stripe_meta_t                   out_meta_q;
  logic         [NumChannels-1:0] out_got_q;
  logic         [NumChannels-1:0] orphan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_mrr_q   <= 1'b0;
      out_meta_q  <= '0;
      out_got_q   <= '0;
      orphan_q    <= '0;
    end else begin
      out_valid_q <= release_head;
      orphan_q    <= orphan;
      if (release_head) begin
        out_mrr_q               <= head.exp.mrr;
        out_meta_q.tag          <= head.exp.tag;
        out_meta_q.addr         <= head.exp.addr;
        out_meta_q.erase_mask   <= head.exp.erase_mask;
        out_meta_q.missing_mask <= head.exp.expect_mask & ~head_got;
        out_got_q               <= head_got;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      stripe_data_o[c] = out_got_q[c] ? buffer_data[c] : '0;
      mrr_data_o[c]    = out_got_q[c] ? buffer_data[c][7:0] : '0;
    end
  end

  assign stripe_valid_o = out_valid_q && !out_mrr_q;
  assign stripe_meta_o  = out_meta_q;
  assign mrr_valid_o    = out_valid_q && out_mrr_q;
  assign orphan_o       = orphan_q;
  assign retired_o      = (retired_q != '0) || out_valid_q;
  assign idle_o         = empty && !out_valid_q;

  // Assertions
  `SF_ASSERT_NEVER(RecordOverflow, push && full && !release_head, clk_i, rst_ni)
  `SF_ASSERT_NEVER(RetireUnknownRead, retire_i && !flush_i && (retired_q >= count_q), clk_i, rst_ni)
  `SF_ASSERT_NEVER(RetiredAfterFlush, retire_i && flush_i, clk_i, rst_ni)
  `SF_ASSERT_NEVER(MatchOnFreeRecord, |match && empty, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(StripeValidKnown, {stripe_valid_o, mrr_valid_o, orphan_o}, clk_i, rst_ni)
  `SF_COVER(StripeComplete, release_head && head_complete && !head.exp.mrr, clk_i, rst_ni)
  `SF_COVER(StripeMissing, release_head && !head_complete && !head.exp.mrr, clk_i, rst_ni)
  `SF_COVER(QueueFull, full, clk_i, rst_ni)

endmodule
