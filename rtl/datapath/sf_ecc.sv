// RS(10,8) encoders and erasure-capable decoders of one group.
// Writes are encoded in one registered stage with the address key of each channel added to
// both check symbols (key zero for a poisoned line). Reads are decoded per channel in three
// stages with the marks of the stripe's rank, and leave key-free with a status per channel.
`include "sf_assert.svh"

module sf_ecc
  import sf_pkg::*;
#(
    parameter int unsigned NumDecoders = NumChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // Encode
    input  logic                                          enc_in_valid_i,
    input  logic     [NumChannels-1:0][ChanDataWidth-1:0] enc_in_data_i,
    input  wr_meta_t                                      enc_in_meta_i,
    output logic                                          enc_out_valid_o,
    output logic     [NumChannels-1:0][   BurstWidth-1:0] enc_out_data_o,

    // Decode
    input  group_marks_t                                   marks_i,
    input  logic                                           stripe_valid_i,
    input  stripe_meta_t                                   stripe_meta_i,
    input  logic         [NumChannels-1:0][BurstWidth-1:0] stripe_data_i,
    output logic                                           dec_valid_o,
    output stripe_meta_t                                   dec_meta_o,
    output logic         [NumChannels-1:0][BurstWidth-1:0] dec_data_o,
    output chan_dec_t    [NumChannels-1:0]                 dec_status_o
);

  localparam int unsigned DecStages = 3;

  // ---------------------------------------------------------------------------
  // Encoders
  // ---------------------------------------------------------------------------

  line_hash_t                                   enc_hash;
  logic       [NumChannels-1:0][BurstWidth-1:0] enc_burst;
  logic                                         enc_valid_q;
  logic       [NumChannels-1:0][BurstWidth-1:0] enc_data_q;

  assign enc_hash = enc_in_meta_i.poison ? line_hash_t'('0) : addr_hash(enc_in_meta_i.addr);

  for (genvar c = 0; c < NumChannels; c++) begin : gen_enc
    sf_ecc_enc #(
        .Channel(c)
    ) u_enc (
        .data_i (enc_in_data_i[c]),
        .hash_i (enc_hash),
        .burst_o(enc_burst[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_valid_q <= 1'b0;
    end else begin
      enc_valid_q <= enc_in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_in_valid_i) begin
      enc_data_q <= enc_burst;
    end
  end

  assign enc_out_valid_o = enc_valid_q;
  assign enc_out_data_o  = enc_data_q;

  // ---------------------------------------------------------------------------
  // Decoders
  // ---------------------------------------------------------------------------

  line_hash_t dec_hash;

  assign dec_hash = addr_hash(stripe_meta_i.addr);

  for (genvar c = 0; c < NumDecoders; c++) begin : gen_dec
    sf_ecc_dec #(
        .Channel(c)
    ) u_dec (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (stripe_valid_i),
        .burst_i (stripe_data_i[c]),
        .hash_i  (dec_hash),
        .marks_i (marks_i[stripe_meta_i.addr.rank][c]),
        .data_o  (dec_data_o[c]),
        .status_o(dec_status_o[c])
    );
  end

  // Channels without a decoder, in the layout of the encoders alone
  for (genvar c = NumDecoders; c < NumChannels; c++) begin : gen_no_dec
    assign dec_data_o[c]   = '0;
    assign dec_status_o[c] = '0;
  end

  // Stripe meta beside the decoders
  logic         [DecStages-1:0] meta_valid_q;
  stripe_meta_t [DecStages-1:0] meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
      meta_q       <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[DecStages-2:0], stripe_valid_i};
      if (stripe_valid_i) meta_q[0] <= stripe_meta_i;
      for (int unsigned s = 1; s < DecStages; s++) begin
        if (meta_valid_q[s-1]) meta_q[s] <= meta_q[s-1];
      end
    end
  end

  assign dec_valid_o = meta_valid_q[DecStages-1];
  assign dec_meta_o  = meta_q[DecStages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `SF_ASSERT_KNOWN(EncValidKnown_A, enc_in_valid_i, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(StripeValidKnown_A, stripe_valid_i, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(EncMetaKnown_A, enc_in_valid_i ? enc_in_meta_i : '0, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(StripeMetaKnown_A, stripe_valid_i ? stripe_meta_i : '0, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(DecStatusKnown_A, dec_valid_o ? dec_status_o : '0, clk_i, rst_ni)
  `SF_COVER(EncPoison_C, enc_in_valid_i && enc_in_meta_i.poison, clk_i, rst_ni)
  `SF_COVER(BackToBack_C, stripe_valid_i && meta_valid_q[0], clk_i, rst_ni)

endmodule
