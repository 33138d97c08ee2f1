// Line address decode to group and DRAM coordinates, registered once.
// Every coordinate bit is picked from the line address with its select, the masked row is XORed
// into the bank group and bank bits, unpopulated bits are cleared and the capacity is checked.
// The population masks are registered from POP, so POP and the map change only while idle.
`include "sf_assert.svh"

module sf_map
  import sf_pkg::*;
#(
    parameter int unsigned MetaWidth = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  pop_cfg_t                       pop_cfg_i,
    input  map_cfg_t                       map_cfg_i,
    input  logic                           valid_i,
    input  logic       [LineAddrWidth-1:0] line_addr_i,
    input  logic       [    MetaWidth-1:0] meta_i,
    output logic                           valid_o,
    output logic                           group_o,
    output dram_addr_t                     addr_o,
    output logic                           decerr_o,
    output logic       [    MetaWidth-1:0] meta_o
);

  localparam int unsigned LimitWidth = 6;

  // Population masks
  logic [LimitWidth-1:0] limit;
  logic [LineAddrWidth-1:0] cap_mask_d, cap_mask_q;
  logic [RankWidth-1:0] rank_mask_d, rank_mask_q;
  logic [BgWidth-1:0] bg_mask_d, bg_mask_q;
  logic [BankWidth-1:0] bank_mask_d, bank_mask_q;
  logic [RowWidth-1:0] row_mask_d, row_mask_q;

  assign limit = LimitWidth'(1'b1) + LimitWidth'(pop_cfg_i.two_dimms) + LimitWidth'(pop_cfg_i.two_ranks)
               + LimitWidth'(pop_cfg_i.bg_log2) + LimitWidth'(pop_cfg_i.bank_log2)
               + LimitWidth'(pop_cfg_i.row_bits) + LimitWidth'(ColWidth);

  always_comb begin
    for (int unsigned i = 0; i < LineAddrWidth; i++) begin
      cap_mask_d[i] = (LimitWidth'(i) >= limit);
    end
    rank_mask_d = {
      pop_cfg_i.two_dimms & pop_cfg_i.two_ranks, pop_cfg_i.two_dimms | pop_cfg_i.two_ranks
    };
    for (int unsigned i = 0; i < BgWidth; i++) begin
      bg_mask_d[i] = (2'(i) < pop_cfg_i.bg_log2);
    end
    for (int unsigned i = 0; i < BankWidth; i++) begin
      bank_mask_d[i] = (2'(i) < pop_cfg_i.bank_log2);
    end
    for (int unsigned i = 0; i < RowWidth; i++) begin
      row_mask_d[i] = (5'(i) < pop_cfg_i.row_bits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_mask_q  <= '1;
      rank_mask_q <= '0;
      bg_mask_q   <= '0;
      bank_mask_q <= '0;
      row_mask_q  <= '0;
    end else begin
      cap_mask_q  <= cap_mask_d;
      rank_mask_q <= rank_mask_d;
      bg_mask_q   <= bg_mask_d;
      bank_mask_q <= bank_mask_d;
      row_mask_q  <= row_mask_d;
    end
  end

  // Bit selects
  function automatic logic select_bit(input logic [LineAddrWidth-1:0] line_addr,
                                      input logic [MapSelWidth-1:0] sel);
    // Selects past the line address read as zero
    if (sel < MapSelWidth'(LineAddrWidth)) begin
      return line_addr[sel];
    end
    return 1'b0;
  endfunction

  logic                      group_d;
  dram_addr_t                raw_d;
  dram_addr_t                addr_d;
  logic                      decerr_d;
  logic       [RowWidth-1:0] row_masked;

  always_comb begin
    group_d = select_bit(line_addr_i, map_cfg_i.group_sel);
    for (int unsigned i = 0; i < RankWidth; i++) begin
      raw_d.rank[i] = select_bit(line_addr_i, map_cfg_i.rank_sel[i]);
    end
    for (int unsigned i = 0; i < BgWidth; i++) begin
      raw_d.bg[i] = select_bit(line_addr_i, map_cfg_i.bg_sel[i]);
    end
    for (int unsigned i = 0; i < BankWidth; i++) begin
      raw_d.bank[i] = select_bit(line_addr_i, map_cfg_i.bank_sel[i]);
    end
    for (int unsigned i = 0; i < RowWidth; i++) begin
      raw_d.row[i] = select_bit(line_addr_i, map_cfg_i.row_sel[i]);
    end
    for (int unsigned i = 0; i < ColWidth; i++) begin
      raw_d.col[i] = select_bit(line_addr_i, map_cfg_i.col_sel[i]);
    end
    decerr_d = |(line_addr_i & cap_mask_q);
  end

  // Row hash into bank group and bank
  always_comb begin
    row_masked  = raw_d.row & row_mask_q;
    addr_d.rank = raw_d.rank & rank_mask_q;
    addr_d.row  = row_masked;
    addr_d.col  = raw_d.col;
    for (int unsigned i = 0; i < BgWidth; i++) begin
      addr_d.bg[i] = (raw_d.bg[i] ^ (^(row_masked & map_cfg_i.bg_xor[i]))) & bg_mask_q[i];
    end
    for (int unsigned i = 0; i < BankWidth; i++) begin
      addr_d.bank[i] = (raw_d.bank[i] ^ (^(row_masked & map_cfg_i.bank_xor[i]))) & bank_mask_q[i];
    end
  end

  // Output register
  logic                       valid_q;
  logic                       group_q;
  dram_addr_t                 addr_q;
  logic                       decerr_q;
  logic       [MetaWidth-1:0] meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      group_q  <= group_d;
      addr_q   <= addr_d;
      decerr_q <= decerr_d;
      meta_q   <= meta_i;
    end
  end

  assign valid_o  = valid_q;
  assign group_o  = group_q;
  assign addr_o   = addr_q;
  assign decerr_o = decerr_q;
  assign meta_o   = meta_q;

  `SF_ASSERT_KNOWN(MapOutKnown, valid_o ? {group_o, addr_o, decerr_o} : '0, clk_i, rst_ni)
  `SF_ASSERT(MapRankPopulated, !valid_o || ((addr_o.rank & ~rank_mask_q) == '0), clk_i, rst_ni)

endmodule
