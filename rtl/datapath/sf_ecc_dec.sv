// RS(10,8) decoder of one channel: eight codewords per cycle in three stages.
// Stage 1 removes the address key and forms the syndromes S1 = r(alpha) and S2 = r(alpha^2).
// Stage 2 either locates a single error (no marks) or solves for the marked symbols, and
// stage 3 applies the corrections and flags the channel suspect. Uncorrectable codewords, and
// every codeword of a suspect channel, leave with their received key-free symbols.
`include "sf_assert.svh"

module sf_ecc_dec
  import sf_pkg::*;
  import sf_ecc_pkg::*;
  import sf_ecc_tables_pkg::*;
#(
    parameter int Channel = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        valid_i,
    input logic       [BurstWidth-1:0] burst_i,
    input line_hash_t                  hash_i,
    input mark_t      [           1:0] marks_i,

    output logic      [BurstWidth-1:0] data_o,
    output chan_dec_t                  status_o
);

  localparam int unsigned SyndromeWidth = 2 * SymbolWidth;

  typedef logic [NumCodewords-1:0][SyndromeWidth-1:0] syndromes_t;

  // ---------------------------------------------------------------------------
  // Stage 1: key removal, syndromes, marks
  // ---------------------------------------------------------------------------

  burst_cw_t                    rx_cw;
  syndromes_t                   syndrome;
  logic                         mark_a_ok;
  logic                         mark_b_ok;
  dec_mode_e                    mode_d;
  logic       [DevIdxWidth-1:0] pos_a_d;
  logic       [DevIdxWidth-1:0] pos_b_d;

  always_comb begin
    rx_cw = burst_to_cw(burst_i);
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      logic [SymbolWidth-1:0] key;
      key = mat_mul(KeyRows[Channel], hash_i[w]);
      rx_cw[w][DataSymbols] ^= key;
      rx_cw[w][DataSymbols+1] ^= key;
      for (int unsigned i = 0; i < SyndromeWidth; i++) begin
        syndrome[w][i] = ^(CwWidth'(rx_cw[w]) & SyndromeRows[i]);
      end
    end
  end

  // A mark beyond the ten devices is ignored, and two marks on one device count once
  always_comb begin
    mark_a_ok = marks_i[0].valid && (marks_i[0].dev < DevIdxWidth'(NumDevices));
    mark_b_ok = marks_i[1].valid && (marks_i[1].dev < DevIdxWidth'(NumDevices)) &&
                !(mark_a_ok && (marks_i[1].dev == marks_i[0].dev));
    mode_d = DEC_LOCATE;
    pos_a_d = '0;
    pos_b_d = '0;
    if (mark_a_ok && mark_b_ok) begin
      mode_d  = DEC_TWO_MARKS;
      pos_a_d = marks_i[0].dev;
      pos_b_d = marks_i[1].dev;
    end else if (mark_a_ok) begin
      mode_d  = DEC_ONE_MARK;
      pos_a_d = marks_i[0].dev;
    end else if (mark_b_ok) begin
      mode_d  = DEC_ONE_MARK;
      pos_a_d = marks_i[1].dev;
    end
  end

  logic                         valid1_q;
  burst_cw_t                    rx1_q;
  syndromes_t                   syndrome1_q;
  dec_mode_e                    mode1_q;
  logic       [DevIdxWidth-1:0] pos_a1_q;
  logic       [DevIdxWidth-1:0] pos_b1_q;
  logic       [SymbolWidth-1:0] inv_a1_q;
  logic       [SymbolWidth-1:0] inv_b1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      rx1_q       <= rx_cw;
      syndrome1_q <= syndrome;
      mode1_q     <= mode_d;
      pos_a1_q    <= pos_a_d;
      pos_b1_q    <= pos_b_d;
      inv_a1_q    <= PairInverse[pos_a_d][pos_b_d];
      inv_b1_q    <= PairInverse[pos_b_d][pos_a_d];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: locate or erasure solve
  // ---------------------------------------------------------------------------

  logic [NumCodewords-1:0]                  ue2_d;
  logic [NumCodewords-1:0]                  corr2_d;
  logic [NumCodewords-1:0][ NumDevices-1:0] hit2_d;
  logic [NumCodewords-1:0][SymbolWidth-1:0] value2_d;
  logic [NumCodewords-1:0][SymbolWidth-1:0] value_a2_d;
  logic [NumCodewords-1:0][SymbolWidth-1:0] value_b2_d;

  always_comb begin
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      logic [SymbolWidth-1:0]                  s1;
      logic [SymbolWidth-1:0]                  s2;
      logic [ NumDevices-1:0][SymbolWidth-1:0] located;
      logic [ NumDevices-1:0][SymbolWidth-1:0] unlocated;
      logic [ NumDevices-1:0]                  hit;
      logic [SymbolWidth-1:0]                  hit_value;

      s1 = syndrome1_q[w][SymbolWidth-1:0];
      s2 = syndrome1_q[w][SyndromeWidth-1:SymbolWidth];

      // Single error at d when S2 = S1 * X_d, with value S1 / X_d
      hit_value = '0;
      for (int unsigned d = 0; d < NumDevices; d++) begin
        located[d]   = mat_mul(PosMulRows[d], s1);
        unlocated[d] = mat_mul(PosDivRows[d], s1);
        hit[d]       = (s1 != '0) && (s2 == located[d]);
        if (hit[d]) hit_value |= unlocated[d];
      end

      ue2_d[w]      = 1'b0;
      corr2_d[w]    = 1'b0;
      hit2_d[w]     = '0;
      value2_d[w]   = '0;
      value_a2_d[w] = '0;
      value_b2_d[w] = '0;

      case (mode1_q)
        DEC_LOCATE: begin
          if (hit != '0) begin
            corr2_d[w]  = 1'b1;
            hit2_d[w]   = hit;
            value2_d[w] = hit_value;
          end else if ((s1 != '0) || (s2 != '0)) begin
            ue2_d[w] = 1'b1;
          end
        end
        DEC_ONE_MARK: begin
          if (s2 == located[pos_a1_q]) begin
            value_a2_d[w] = unlocated[pos_a1_q];
          end else begin
            ue2_d[w] = 1'b1;
          end
        end
        DEC_TWO_MARKS: begin
          value_a2_d[w] = gf_mul(s2 ^ located[pos_b1_q], inv_a1_q);
          value_b2_d[w] = gf_mul(s2 ^ located[pos_a1_q], inv_b1_q);
        end
        default: begin
          ue2_d[w] = 1'b1;
        end
      endcase
    end
  end

  logic                                          valid2_q;
  burst_cw_t                                     rx2_q;
  dec_mode_e                                     mode2_q;
  logic      [ DevIdxWidth-1:0]                  pos_a2_q;
  logic      [ DevIdxWidth-1:0]                  pos_b2_q;
  logic      [NumCodewords-1:0]                  ue2_q;
  logic      [NumCodewords-1:0]                  corr2_q;
  logic      [NumCodewords-1:0][ NumDevices-1:0] hit2_q;
  logic      [NumCodewords-1:0][SymbolWidth-1:0] value2_q;
  logic      [NumCodewords-1:0][SymbolWidth-1:0] value_a2_q;
  logic      [NumCodewords-1:0][SymbolWidth-1:0] value_b2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      rx2_q      <= rx1_q;
      mode2_q    <= mode1_q;
      pos_a2_q   <= pos_a1_q;
      pos_b2_q   <= pos_b1_q;
      ue2_q      <= ue2_d;
      corr2_q    <= corr2_d;
      hit2_q     <= hit2_d;
      value2_q   <= value2_d;
      value_a2_q <= value_a2_d;
      value_b2_q <= value_b2_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: correct and flag
  // ---------------------------------------------------------------------------

  logic      [NumDevices-1:0] mask_a;
  logic      [NumDevices-1:0] mask_b;
  logic      [NumDevices-1:0] corrected_devs;
  logic                       suspect;
  burst_cw_t                  fixed;
  chan_dec_t                  status_d;

  assign mask_a = (mode2_q != DEC_LOCATE) ? dev_onehot(pos_a2_q) : '0;
  assign mask_b = (mode2_q == DEC_TWO_MARKS) ? dev_onehot(pos_b2_q) : '0;

  always_comb begin
    corrected_devs = '0;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      if (corr2_q[w]) corrected_devs |= hit2_q[w];
      for (int unsigned d = 0; d < NumDevices; d++) begin
        fixed[w][d] = rx2_q[w][d];
        if (hit2_q[w][d]) fixed[w][d] ^= value2_q[w];
        if (mask_a[d]) fixed[w][d] ^= value_a2_q[w];
        if (mask_b[d]) fixed[w][d] ^= value_b2_q[w];
      end
    end
    suspect = (ue2_q != '0) || several(corrected_devs);
  end

  always_comb begin
    status_d.ue         = ue2_q;
    status_d.corr       = corr2_q;
    status_d.suspect    = suspect;
    status_d.marks_used = (mode2_q == DEC_TWO_MARKS);
    status_d.marks[0]   = '{valid: mode2_q != DEC_LOCATE, dev: pos_a2_q};
    status_d.marks[1]   = '{valid: mode2_q == DEC_TWO_MARKS, dev: pos_b2_q};
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      status_d.corr_dev[w] = corr2_q[w] ? dev_index(hit2_q[w]) : NoDevice;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else if (valid2_q) begin
      status_o <= status_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      data_o <= cw_to_burst(suspect ? rx2_q : fixed);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar w = 0; w < NumCodewords; w++) begin : gen_check
    `SF_ASSERT(HitOneHot_A, !valid2_q || $onehot0(hit2_q[w]), clk_i, rst_ni)
    `SF_ASSERT_NEVER(UeAndCorr_A, valid2_q && ue2_q[w] && corr2_q[w], clk_i, rst_ni)
  end

  `SF_ASSERT_KNOWN(ValidKnown_A, {valid1_q, valid2_q}, clk_i, rst_ni)
  `SF_ASSERT_KNOWN(ModeKnown_A, valid2_q ? mode2_q : DEC_LOCATE, clk_i, rst_ni)
  `SF_COVER(TwoMarks_C, valid2_q && (mode2_q == DEC_TWO_MARKS), clk_i, rst_ni)
  `SF_COVER(OneMarkUe_C, valid2_q && (mode2_q == DEC_ONE_MARK) && (ue2_q != '0), clk_i, rst_ni)
  `SF_COVER(Suspect_C, valid2_q && suspect, clk_i, rst_ni)

endmodule
