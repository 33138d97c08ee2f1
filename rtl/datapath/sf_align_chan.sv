// One channel of the read aligner.
// Bursts come back in command order, so the records that expect this channel wait in a FIFO of
// record indices and each burst belongs to the head. A head whose data has not come within
// rd_lat_max cycles can't be served any more and is dropped, so a lost burst never shifts the data
// of later reads. The burst is written to this channel's buffer at its record's index.
`include "sf_assert.svh"

module sf_align_chan
  import sf_pkg::*;
#(
    parameter int unsigned RecordDepth = 64,
    parameter int unsigned StampWidth = 8,
    localparam int unsigned RecordIdxWidth = $clog2(RecordDepth)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic [StampWidth-1:0] now_i,
    input logic [           5:0] rd_lat_max_i,

    // Record that expects this channel, issued in this cycle
    input logic                      expect_i,
    input logic [RecordIdxWidth-1:0] expect_idx_i,

    // Burst from the PHY
    input  logic                      rddata_valid_i,
    input  logic [    BurstWidth-1:0] rddata_i,
    output logic                      match_o,
    output logic [RecordIdxWidth-1:0] match_idx_o,
    output logic                      orphan_o,

    // Buffer read, data in the next cycle
    input  logic                      rd_en_i,
    input  logic [RecordIdxWidth-1:0] rd_idx_i,
    output logic [    BurstWidth-1:0] rd_data_o
);

  typedef logic [StampWidth-1:0] stamp_t;

  typedef struct packed {
    logic [RecordIdxWidth-1:0] idx;
    stamp_t                    expiry;
  } pending_t;

  pending_t                    pending_in;
  pending_t                    pending_head;
  logic                        pending_empty;
  logic                        pending_full;
  logic                        pending_pop;
  logic                        arrive;
  logic                        expired;

  // The fill level is not needed, the empty and full flags say enough
  logic     [RecordIdxWidth:0] unused_count;

  // Waiting records, with the cycle they stop taking data
  assign pending_in.idx    = expect_idx_i;
  assign pending_in.expiry = now_i + StampWidth'(rd_lat_max_i);

  sf_fifo #(
      .Width($bits(pending_t)),
      .Depth(RecordDepth)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (expect_i),
      .data_i (pending_in),
      .pop_i  (pending_pop),
      .data_o (pending_head),
      .empty_o(pending_empty),
      .full_o (pending_full),
      .count_o(unused_count)
  );

  // Match or expire the head
  stamp_t slack;

  assign slack       = now_i - pending_head.expiry;
  assign arrive      = rddata_valid_i && !flush_i;
  assign expired     = !pending_empty && !slack[StampWidth-1];
  assign match_o     = arrive && !pending_empty;
  assign match_idx_o = pending_head.idx;
  assign pending_pop = !flush_i && (match_o || expired);
  assign orphan_o    = arrive && pending_empty;

  // Burst buffer indexed by record
  sf_ram_1r1w #(
      .Width(BurstWidth),
      .Depth(RecordDepth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (match_o),
      .waddr_i(match_idx_o),
      .wdata_i(rddata_i),
      .re_i   (rd_en_i),
      .raddr_i(rd_idx_i),
      .rdata_o(rd_data_o)
  );

  `SF_ASSERT_NEVER(PendingOverflow, expect_i && pending_full && !pending_pop && !flush_i, clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(MatchPastDeadline, match_o && !slack[StampWidth-1] && (slack != '0), clk_i,
                   rst_ni)
  `SF_ASSERT_KNOWN(MatchKnown, {match_o, orphan_o}, clk_i, rst_ni)
  `SF_COVER(BurstMatched, match_o, clk_i, rst_ni)
  `SF_COVER(BurstOrphaned, orphan_o, clk_i, rst_ni)
  `SF_COVER(HeadExpired, expired && !match_o, clk_i, rst_ni)

endmodule
