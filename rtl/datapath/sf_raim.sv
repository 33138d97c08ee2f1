// Parity generation, channel reconstruction and parity cross-check of one group.
// The write side XORs the four data slices of a line into the parity channel's data. The read
// side takes the decoded stripe through three stages: the parity sum, then suspects and the
// cross-check that pick the channel to rebuild (or UE), then the rebuilt slice is selected into
// the line, which goes to the read return buffer or the maintenance data buffer with one decode
// event for the RAS unit. Every stripe takes the same three cycles, whatever it needs. The data
// path of every stage is bitwise per codeword and sits in sf_raim_slice, two codewords a slice,
// so this module holds the decoder summary, the cross-check, the event and the valids.
`include "sf_assert.svh"

module sf_raim
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input  logic                                          wr_line_valid_i,
    input  logic     [  LineWidth-1:0]                    wr_line_i,
    input  wr_meta_t                                      wr_meta_i,
    output logic                                          enc_in_valid_o,
    output logic     [NumChannels-1:0][ChanDataWidth-1:0] enc_in_data_o,
    output wr_meta_t                                      enc_in_meta_o,

    // Read side
    input logic                                           dec_valid_i,
    input stripe_meta_t                                   dec_meta_i,
    input logic         [NumChannels-1:0][BurstWidth-1:0] dec_data_i,
    input chan_dec_t    [NumChannels-1:0]                 dec_status_i,

    // Host return buffer
    output logic                         rrb_wr_valid_o,
    output rd_ret_meta_t                 rrb_wr_meta_o,
    output logic         [LineWidth-1:0] rrb_wr_data_o,

    // Maintenance data buffer
    output logic                   mdb_wr_valid_o,
    output logic [MdbIdxWidth-1:0] mdb_wr_slot_o,
    output logic [  LineWidth-1:0] mdb_wr_data_o,
    output logic                   mdb_wr_ue_o,
    output logic                   mdb_wr_mismatch_o,

    // Decode event for RAS
    output logic       event_valid_o,
    output dec_event_t event_o
);

  localparam int unsigned SliceCodewords = 2;
  localparam int unsigned NumSlices = NumCodewords / SliceCodewords;
  localparam int unsigned SliceDataWidth = SliceCodewords * CwDataWidth;
  localparam int unsigned SliceBurstWidth = SliceCodewords * BurstWidth / NumCodewords;

  // ---------------------------------------------------------------------------
  // Write side: parity data
  // ---------------------------------------------------------------------------

  logic     enc_valid_q;
  wr_meta_t enc_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_valid_q <= 1'b0;
      enc_meta_q  <= '0;
    end else begin
      enc_valid_q <= wr_line_valid_i;
      if (wr_line_valid_i) enc_meta_q <= wr_meta_i;
    end
  end

  assign enc_in_valid_o = enc_valid_q;
  assign enc_in_meta_o  = enc_meta_q;

  // ---------------------------------------------------------------------------
  // Stage 1: parity sum
  // ---------------------------------------------------------------------------

  raim_status_t status_d;

  sf_raim_sum u_sum (
      .meta_i   (dec_meta_i),
      .status_i (dec_status_i),
      .summary_o(status_d)
  );

  logic                                            sum_valid_q;
  rd_tag_t                                         sum_tag_q;
  raim_status_t                                    status_q;
  logic         [NumCodewords-1:0][NumDevices-1:0] sum_sym_diff;
  logic         [NumCodewords-1:0]                 sum_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_tag_q   <= '0;
      status_q    <= '0;
    end else begin
      sum_valid_q <= dec_valid_i;
      if (dec_valid_i) begin
        sum_tag_q <= dec_meta_i.tag;
        status_q  <= status_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: suspects and cross-check
  // ---------------------------------------------------------------------------

  logic        [NumChannels-1:0] rebuild_d;
  logic                          ue_d;
  raim_flags_t                   flags_d;

  sf_raim_check u_check (
      .status_i  (status_q),
      .sym_diff_i(sum_sym_diff),
      .wide_i    (sum_wide),
      .rebuild_o (rebuild_d),
      .ue_o      (ue_d),
      .flags_o   (flags_d)
  );

  logic                              check_valid_q;
  rd_tag_t                           check_tag_q;
  logic        [NumDataChannels-1:0] check_rebuild_q;
  logic                              check_ue_q;
  raim_flags_t                       check_flags_q;

  // The parity channel's slice is never part of the line, so its rebuild bit is dropped here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q   <= 1'b0;
      check_tag_q     <= '0;
      check_rebuild_q <= '0;
      check_ue_q      <= 1'b0;
      check_flags_q   <= '0;
    end else begin
      check_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        check_tag_q     <= sum_tag_q;
        check_rebuild_q <= rebuild_d[NumDataChannels-1:0];
        check_ue_q      <= ue_d;
        check_flags_q   <= flags_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rebuild and select
  // ---------------------------------------------------------------------------

  dec_event_t event_d;

  sf_raim_event u_event (
      .flags_i(check_flags_q),
      .event_o(event_d)
  );

  logic                       rrb_valid_q;
  logic                       mdb_valid_q;
  logic                       event_valid_q;
  rd_tag_t                    out_tag_q;
  logic                       out_ue_q;
  logic                       out_mismatch_q;
  dec_event_t                 out_event_q;
  logic       [LineWidth-1:0] out_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rrb_valid_q    <= 1'b0;
      mdb_valid_q    <= 1'b0;
      event_valid_q  <= 1'b0;
      out_tag_q      <= '0;
      out_ue_q       <= 1'b0;
      out_mismatch_q <= 1'b0;
      out_event_q    <= '0;
    end else begin
      rrb_valid_q   <= check_valid_q && !check_tag_q.maint;
      mdb_valid_q   <= check_valid_q && check_tag_q.maint;
      event_valid_q <= check_valid_q;
      if (check_valid_q) begin
        out_tag_q      <= check_tag_q;
        out_ue_q       <= check_ue_q;
        out_mismatch_q <= event_d.mismatch || (event_d.suspect != '0);
        out_event_q    <= event_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data path by codeword slices
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    localparam int unsigned DataBase = s * SliceDataWidth;
    localparam int unsigned BurstBase = s * SliceBurstWidth;

    logic [NumDataChannels-1:0][SliceDataWidth-1:0] wr_data;
    logic [NumChannels-1:0][SliceDataWidth-1:0] enc_data;
    logic [NumChannels-1:0][SliceBurstWidth-1:0] dec_data;
    logic [NumDataChannels-1:0][SliceDataWidth-1:0] line;

    for (genvar k = 0; k < NumDataChannels; k++) begin : gen_data_chan
      assign wr_data[k] = wr_line_i[k*ChanDataWidth+DataBase+:SliceDataWidth];
      assign out_line[k*ChanDataWidth+DataBase+:SliceDataWidth] = line[k];
    end

    for (genvar c = 0; c < NumChannels; c++) begin : gen_chan
      assign dec_data[c] = dec_data_i[c][BurstBase+:SliceBurstWidth];
      assign enc_in_data_o[c][DataBase+:SliceDataWidth] = enc_data[c];
    end

    sf_raim_slice #(
        .FirstCodeword(s * SliceCodewords),
        .Codewords    (SliceCodewords)
    ) u_slice (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .wr_line_valid_i(wr_line_valid_i),
        .wr_data_i      (wr_data),
        .enc_data_o     (enc_data),
        .dec_valid_i    (dec_valid_i),
        .dec_data_i     (dec_data),
        .sym_diff_o     (sum_sym_diff[s*SliceCodewords+:SliceCodewords]),
        .wide_o         (sum_wide[s*SliceCodewords+:SliceCodewords]),
        .sum_valid_i    (sum_valid_q),
        .check_valid_i  (check_valid_q),
        .rebuild_i      (check_rebuild_q),
        .line_o         (line)
    );
  end

  assign rrb_wr_valid_o       = rrb_valid_q;
  assign rrb_wr_meta_o.tag    = out_tag_q;
  assign rrb_wr_meta_o.slverr = out_ue_q;
  assign rrb_wr_data_o        = out_line;

  assign mdb_wr_valid_o       = mdb_valid_q;
  assign mdb_wr_slot_o        = out_tag_q.slot[MdbIdxWidth-1:0];
  assign mdb_wr_data_o        = out_line;
  assign mdb_wr_ue_o          = out_ue_q;
  assign mdb_wr_mismatch_o    = out_mismatch_q;

  assign event_valid_o        = event_valid_q;
  assign event_o              = out_event_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SF_ASSERT_KNOWN(ValidKnown_A, {wr_line_valid_i, dec_valid_i}, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(DecMetaKnown_A, dec_valid_i ? dec_meta_i : '0, clk_i, rst_ni)
  `SF_ASSERT_NEVER(BothBuffers_A, rrb_valid_q && mdb_valid_q, clk_i, rst_ni)
  `SF_ASSERT(EventPerLine_A, event_valid_q == (rrb_valid_q || mdb_valid_q), clk_i, rst_ni)
  `SF_ASSERT(OneRebuild_A, !sum_valid_q || $onehot0(rebuild_d), clk_i, rst_ni)
  `SF_ASSERT(MdbSlotRange_A,
             !(dec_valid_i && dec_meta_i.tag.maint) || (dec_meta_i.tag.slot < SlotWidth'(MdbDepth)),
             clk_i, rst_ni)
  `SF_ASSERT_NEVER(RebuildAndUe_A, sum_valid_q && ue_d && (rebuild_d != '0), clk_i, rst_ni)
  `SF_COVER(Blamed_C, sum_valid_q && flags_d.mismatch && flags_d.blame, clk_i, rst_ni)
  `SF_COVER(Unblamed_C, sum_valid_q && flags_d.mismatch && !flags_d.blame, clk_i, rst_ni)
  `SF_COVER(Rebuild_C, sum_valid_q && (rebuild_d != '0), clk_i, rst_ni)
  `SF_COVER(LineUe_C, sum_valid_q && ue_d, clk_i, rst_ni)
  `SF_COVER(MaintMismatch_C, mdb_valid_q && out_mismatch_q, clk_i, rst_ni)
  `SF_COVER(MaintLine_C, mdb_valid_q, clk_i, rst_ni)

endmodule
