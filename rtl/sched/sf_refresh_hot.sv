// Hot-row tracker of one group: eight space-saving counters per bank in a RAM that is read
// and written once per ACT. The ACT reads its bank's line, the next cycle matches the row or
// takes the entry with the lowest count, and the cycle after writes the line back and flags
// the bank hot when the count reaches the threshold. A cleared bank reads as empty.
`include "sf_assert.svh"

module sf_refresh_hot
  import sf_pkg::*;
  import sf_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ACT as picked
    input logic                     act_valid_i,
    input logic [FlatBankWidth-1:0] act_bank_i,
    input logic [     RowWidth-1:0] act_row_i,

    // Retired RFM or refresh-window boundary per bank
    input logic [NumFlatBanks-1:0] clear_i,
    input logic [            15:0] threshold_i,

    output logic [NumFlatBanks-1:0] hot_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned TrackIdxWidth = $clog2(Slots);

  typedef struct packed {
    logic [RowWidth-1:0]   row;
    logic [CountWidth-1:0] count;
  } track_t;

  typedef track_t [Slots-1:0] line_t;

  localparam int unsigned LineBits = $bits(line_t);

  // Lines of banks cleared since their last write read as empty
  logic  [ NumFlatBanks-1:0] fresh_q;
  logic  [ NumFlatBanks-1:0] hot_q;

  // Read stage
  logic                      look_valid_q;
  logic  [FlatBankWidth-1:0] look_bank_q;
  logic  [     RowWidth-1:0] look_row_q;
  logic                      look_fresh_q;
  logic  [     LineBits-1:0] line_rd;
  logic  [     LineBits-1:0] line_bits_next;

  // Write stage
  logic                      put_valid_q;
  logic  [FlatBankWidth-1:0] put_bank_q;
  logic  [     RowWidth-1:0] put_row_q;
  line_t                     put_line_q;
  logic  [TrackIdxWidth-1:0] put_slot_q;

  line_t                     line_next;
  logic  [   CountWidth-1:0] count_next;
  logic                      put_hot;

  sf_ram_1r1w #(
      .Width(LineBits),
      .Depth(NumFlatBanks)
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (put_valid_q),
      .waddr_i(put_bank_q),
      .wdata_i(line_bits_next),
      .re_i   (act_valid_i),
      .raddr_i(act_bank_i),
      .rdata_o(line_rd)
  );

  // Look stage: match the row, else take the lowest count (space-saving)
  line_t                     line;
  logic  [        Slots-1:0] match;
  logic                      hit;
  logic  [TrackIdxWidth-1:0] hit_slot;
  logic  [TrackIdxWidth-1:0] low_slot;

  always_comb begin
    line = line_t'(line_rd);
    if (look_fresh_q) begin
      line = '0;
    end
  end
  assign line_bits_next = LineBits'(line_next);

  for (genvar s = 0; s < Slots; s++) begin : g_match
    assign match[s] = line[s].count != '0 && line[s].row == look_row_q;
  end

  always_comb begin
    hit      = |match;
    hit_slot = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (match[s]) begin
        hit_slot = TrackIdxWidth'(s);
      end
    end
  end

  // Lowest count as a three-level tree
  always_comb begin
    logic [3:0][TrackIdxWidth-1:0] pair;
    logic [1:0][TrackIdxWidth-1:0] quad;
    for (int unsigned p = 0; p < 4; p++) begin
      pair[p] = (line[2*p+1].count < line[2*p].count) ? TrackIdxWidth'(2*p+1) : TrackIdxWidth'(2*p);
    end
    for (int unsigned q = 0; q < 2; q++) begin
      quad[q] = (line[pair[2*q+1]].count < line[pair[2*q]].count) ? pair[2*q+1] : pair[2*q];
    end
    low_slot = (line[quad[1]].count < line[quad[0]].count) ? quad[1] : quad[0];
  end

  // Write stage: count, write back, flag the bank
  always_comb begin
    count_next = (put_line_q[put_slot_q].count == '1) ? put_line_q[put_slot_q].count
                                                      : put_line_q[put_slot_q].count + 1'b1;
    line_next = put_line_q;
    line_next[put_slot_q].row = put_row_q;
    line_next[put_slot_q].count = count_next;
    put_hot = threshold_i != '0 && count_next >= threshold_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_bank_q  <= '0;
      look_row_q   <= '0;
      look_fresh_q <= 1'b0;
      put_valid_q  <= 1'b0;
      put_bank_q   <= '0;
      put_row_q    <= '0;
      put_line_q   <= '0;
      put_slot_q   <= '0;
    end else begin
      look_valid_q <= act_valid_i;
      look_bank_q  <= act_bank_i;
      look_row_q   <= act_row_i;
      look_fresh_q <= fresh_q[act_bank_i];
      put_valid_q  <= look_valid_q;
      put_bank_q   <= look_bank_q;
      put_row_q    <= look_row_q;
      put_line_q   <= line;
      put_slot_q   <= hit ? hit_slot : low_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
      hot_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < NumFlatBanks; b++) begin
        if (clear_i[b]) begin
          fresh_q[b] <= 1'b1;
          hot_q[b]   <= 1'b0;
        end else if (put_valid_q && int'(put_bank_q) == int'(b)) begin
          fresh_q[b] <= 1'b0;
          hot_q[b]   <= hot_q[b] || put_hot;
        end
      end
    end
  end

  assign hot_o = hot_q;

  // ACTs to one bank are at least RC apart, so a line is never read while its update is in flight
  `SF_ASSERT_NEVER(
      ReadDuringUpdate,
      act_valid_i && ((look_valid_q && look_bank_q == act_bank_i) || (put_valid_q && put_bank_q == act_bank_i)),
      clk_i, rst_ni)
  `SF_COVER(BankHot, |hot_q, clk_i, rst_ni)

endmodule
