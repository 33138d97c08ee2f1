// Per-channel read deskew into one stripe.
// Every RD or MRR leaves a record in an issue-ordered queue of 64, and each channel files its
// bursts in its own buffer under the record index. The buffers are read at the head record every
// cycle, so the head's bursts wait on their outputs, or in a bypass register for one cycle after
// landing. The head leaves once it has retired and its bursts are in, or at its deadline with the
// late channels marked missing.
`include "sf_assert.svh"

module sf_align
  import sf_pkg::*;
#(
    parameter int unsigned RecordDepth = AlignDepth
) (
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

  localparam int unsigned RecordIdxWidth = $clog2(RecordDepth);
  localparam int unsigned CountWidth = RecordIdxWidth + 1;
  localparam int unsigned StampWidth = 8;

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [RecordIdxWidth-1:0] record_idx_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [NumChannels-1:0] chan_mask_t;

  typedef struct packed {
    exp_rd_t exp;
    stamp_t  due;
  } record_t;

  // Kills reach us through the expect mask of each record, and the write and retry settings
  // belong to the issue stage
  logic unused_inputs;
  assign unused_inputs = ^{chan_state_i, phy_cfg_i.wrdata_lat, phy_cfg_i.retry_limit,
                           phy_cfg_i.alert_window, phy_cfg_i.ca_window};

  // Cycle stamp
  stamp_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // The last burst of a read issued in cycle t lands by t + rd_lat_max, which is the cycle the
  // head's flags for the next cycle see it
  stamp_t push_due;

  assign push_due = now_q + StampWidth'(phy_cfg_i.rd_lat_max);

  function automatic logic is_due(input stamp_t now, input stamp_t due);
    stamp_t slack;
    slack = now - due;
    return !slack[StampWidth-1];
  endfunction

  // Record queue
  record_t     [RecordDepth-1:0] record_q;
  chan_mask_t  [RecordDepth-1:0] got_q;
  chan_mask_t  [RecordDepth-1:0] got_d;
  record_idx_t                   head_q;
  record_idx_t                   head_next_q;
  record_idx_t                   tail_q;
  count_t                        count_q;
  count_t                        count_d;
  count_t                        retired_q;
  count_t                        retired_d;
  logic                          push;
  logic                          leave;
  logic                          release_head;

  assign push    = exp_valid_i && !flush_i;
  assign count_d = count_q + CountWidth'(push) - CountWidth'(release_head);

  // Buffer read at the head of the next cycle
  record_idx_t read_idx;
  logic        read_enable;

  assign read_idx    = leave ? head_next_q : head_q;
  assign read_enable = (count_d != '0);

  // Channels
  logic        [NumChannels-1:0]                 match;
  record_idx_t [NumChannels-1:0]                 match_idx;
  logic        [NumChannels-1:0]                 orphan;
  logic        [NumChannels-1:0][BurstWidth-1:0] buffer_data;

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
        .rd_en_i       (read_enable),
        .rd_idx_i      (read_idx),
        .rd_data_o     (buffer_data[c])
    );
  end

  // Bursts landing now for the head of the next cycle, which the buffer read misses. Every burst
  // is caught, so the capture enable is the valid pin itself.
  logic [NumChannels-1:0]                 bypass_hit;
  logic [NumChannels-1:0][BurstWidth-1:0] bypass_data_q;

  for (genvar c = 0; c < NumChannels; c++) begin : g_bypass
    assign bypass_hit[c] = match[c] && (match_idx[c] == read_idx);

    always_ff @(posedge clk_i) begin
      if (phy_rddata_valid_i[c]) begin
        bypass_data_q[c] <= phy_rddata_i[c];
      end
    end
  end

  // Arrival marks, cleared as a record leaves so a new record starts with none
  always_comb begin
    got_d = got_q;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (match[c]) begin
        got_d[match_idx[c]][c] = 1'b1;
      end
    end
    if (release_head) begin
      got_d[head_q] = '0;
    end
  end

  // The record array is written one cycle after the push, which keeps exp_valid_i off its write
  // enables, and the successor lookup takes the record from the write register until then
  logic        record_wr_valid_q;
  record_idx_t record_wr_idx_q;
  record_t     record_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_wr_valid_q <= 1'b0;
    end else begin
      record_wr_valid_q <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      record_wr_idx_q <= tail_q;
      record_wr_q     <= '{exp: exp_i, due: push_due};
    end
  end

  // Record payload is qualified by the queue pointers
  always_ff @(posedge clk_i) begin
    if (record_wr_valid_q) begin
      record_q[record_wr_idx_q] <= record_wr_q;
    end
  end

  function automatic record_t record_at(input record_idx_t idx);
    if (record_wr_valid_q && (record_wr_idx_q == idx)) begin
      return record_wr_q;
    end
    return record_q[idx];
  endfunction

  // Head flags
  exp_rd_t    head_exp_q;
  stamp_t     head_due_q;
  chan_mask_t head_got_q;
  logic       head_ready_q;
  logic       head_valid_q;
  logic       retired_any_q;

  // The buffer address leaves the flush out, because a flush resets everything it could pick
  assign leave        = head_valid_q && head_ready_q && (retired_any_q || retire_i);
  assign release_head = leave && !flush_i;

  // Head flags for the next cycle, worked out for the head staying and for its successor before
  // the release picks one, because the release comes late in the cycle
  record_t    next_record;
  chan_mask_t stay_match;
  chan_mask_t next_match;
  chan_mask_t stay_got;
  chan_mask_t next_got;
  logic       stay_ready;
  logic       next_ready;
  logic       push_only;

  exp_rd_t    head_exp_d;
  stamp_t     head_due_d;
  chan_mask_t head_got_d;
  logic       head_ready_d;

  for (genvar c = 0; c < NumChannels; c++) begin : g_head_match
    assign stay_match[c] = match[c] && (match_idx[c] == head_q);
    assign next_match[c] = match[c] && (match_idx[c] == head_next_q);
  end

  assign next_record = record_at(head_next_q);
  assign stay_got = (got_q[head_q] | stay_match) & head_exp_q.expect_mask;
  assign next_got = (got_q[head_next_q] | next_match) & next_record.exp.expect_mask;
  assign stay_ready = head_ready_q || (stay_got == head_exp_q.expect_mask) || is_due(
      now_q, head_due_q
  );
  assign next_ready = (next_got == next_record.exp.expect_mask) || is_due(now_q, next_record.due);
  assign push_only = (count_q == '0) || ((count_q == count_t'(1'b1)) && release_head);

  always_comb begin
    if (push_only) begin
      head_exp_d   = exp_i;
      head_due_d   = push_due;
      head_got_d   = '0;
      head_ready_d = push && (exp_i.expect_mask == '0);
    end else if (release_head) begin
      head_exp_d   = next_record.exp;
      head_due_d   = next_record.due;
      head_got_d   = next_got;
      head_ready_d = next_ready;
    end else begin
      head_exp_d   = head_exp_q;
      head_due_d   = head_due_q;
      head_got_d   = stay_got;
      head_ready_d = stay_ready;
    end
  end

  assign retired_d = retired_q + CountWidth'(retire_i) - CountWidth'(release_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      head_next_q   <= record_idx_t'(1);
      tail_q        <= '0;
      count_q       <= '0;
      retired_q     <= '0;
      got_q         <= '0;
      head_exp_q    <= '0;
      head_due_q    <= '0;
      head_got_q    <= '0;
      head_ready_q  <= 1'b0;
      head_valid_q  <= 1'b0;
      retired_any_q <= 1'b0;
    end else if (flush_i) begin
      head_q        <= '0;
      head_next_q   <= record_idx_t'(1);
      tail_q        <= '0;
      count_q       <= '0;
      retired_q     <= '0;
      got_q         <= '0;
      head_exp_q    <= '0;
      head_due_q    <= '0;
      head_got_q    <= '0;
      head_ready_q  <= 1'b0;
      head_valid_q  <= 1'b0;
      retired_any_q <= 1'b0;
    end else begin
      got_q <= got_d;
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_head) begin
        head_q      <= head_next_q;
        head_next_q <= head_next_q + 1'b1;
      end
      count_q       <= count_d;
      retired_q     <= retired_d;
      head_exp_q    <= head_exp_d;
      head_due_q    <= head_due_d;
      head_got_q    <= head_got_d;
      head_ready_q  <= head_ready_d;
      head_valid_q  <= (count_d != '0);
      retired_any_q <= (retired_d != '0);
    end
  end

  // Stripe, straight from the buffer outputs and the bypass. Each select drives a whole burst, so
  // we register the two selects apart and keep the output to one AND-OR level.
  logic [NumChannels-1:0]                 orphan_seen_q;
  logic [NumChannels-1:0]                 use_buffer_q;
  logic [NumChannels-1:0]                 use_bypass_q;
  logic [NumChannels-1:0][BurstWidth-1:0] head_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_buffer_q <= '0;
      use_bypass_q <= '0;
    end else if (flush_i) begin
      use_buffer_q <= '0;
      use_bypass_q <= '0;
    end else begin
      use_buffer_q <= head_got_d & ~bypass_hit;
      use_bypass_q <= head_got_d & bypass_hit;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      head_data[c] = ({BurstWidth{use_buffer_q[c]}} & buffer_data[c])
                   | ({BurstWidth{use_bypass_q[c]}} & bypass_data_q[c]);
      stripe_data_o[c] = head_data[c];
      mrr_data_o[c] = head_data[c][7:0];
    end
  end

  assign stripe_valid_o             = release_head && !head_exp_q.mrr;
  assign mrr_valid_o                = release_head && head_exp_q.mrr;
  assign stripe_meta_o.tag          = head_exp_q.tag;
  assign stripe_meta_o.addr         = head_exp_q.addr;
  assign stripe_meta_o.erase_mask   = head_exp_q.erase_mask;
  assign stripe_meta_o.missing_mask = head_exp_q.expect_mask & ~head_got_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_seen_q <= '0;
    end else begin
      orphan_seen_q <= orphan;
    end
  end

  assign orphan_o  = orphan_seen_q;
  assign retired_o = retired_any_q;
  assign idle_o    = !head_valid_q;

  // Assertions
  `SF_ASSERT_NEVER(RecordOverflow, push && (count_q == CountWidth'(RecordDepth)) && !release_head,
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(RetireUnknownRead, retire_i && !flush_i && (retired_q >= count_q), clk_i, rst_ni)
  `SF_ASSERT_NEVER(RetiredAfterFlush, retire_i && flush_i, clk_i, rst_ni)
  `SF_ASSERT_NEVER(MatchOnFreeRecord, |match && (count_q == '0), clk_i, rst_ni)
  `SF_ASSERT(HeadValidCount, head_valid_q == (count_q != '0), clk_i, rst_ni)
  `SF_ASSERT(HeadRecordCopy, !head_valid_q || (head_exp_q == record_at(head_q).exp), clk_i, rst_ni)
  `SF_ASSERT(HeadGotExpected, (head_got_q & ~head_exp_q.expect_mask) == '0, clk_i, rst_ni)
  `SF_ASSERT(HeadDataSelect, (use_buffer_q | use_bypass_q) == head_got_q, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(StripeValidKnown, {stripe_valid_o, mrr_valid_o, orphan_o}, clk_i, rst_ni)
  `SF_COVER(StripeComplete, stripe_valid_o && (stripe_meta_o.missing_mask == '0), clk_i, rst_ni)
  `SF_COVER(StripeMissing, stripe_valid_o && (stripe_meta_o.missing_mask != '0), clk_i, rst_ni)
  `SF_COVER(StripesBackToBack, stripe_valid_o && $past(stripe_valid_o), clk_i, rst_ni)
  `SF_COVER(LeaveOnRetire, release_head && !retired_any_q, clk_i, rst_ni)
  `SF_COVER(QueueFull, count_q == CountWidth'(RecordDepth), clk_i, rst_ni)

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan_check
    `SF_ASSERT_NEVER(MatchOnLeavingRecord, release_head && match[c] && (match_idx[c] == head_q),
                     clk_i, rst_ni)
  end

endmodule
