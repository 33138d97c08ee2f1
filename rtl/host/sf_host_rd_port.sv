// Read side of one AXI port: shape check, decode, read table and R channel.
// A read that fails the shape or capacity check still takes a table entry, so its error beats
// keep their place among the reads with the same ID.
`include "sf_assert.svh"

module sf_host_rd_port
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned IdWidth = AxiIdWidthDflt,
    parameter int unsigned Depth   = PortReadDepth
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     enable_i,
    input pop_cfg_t pop_cfg_i,
    input map_cfg_t map_cfg_i,

    // AXI read address
    input  logic                    arvalid_i,
    output logic                    arready_o,
    input  logic [     IdWidth-1:0] arid_i,
    input  logic [AxiAddrWidth-1:0] araddr_i,
    input  logic [    LenWidth-1:0] arlen_i,
    input  logic [             2:0] arsize_i,
    input  logic [             1:0] arburst_i,

    // AXI read data
    output logic                    rvalid_o,
    input  logic                    rready_i,
    output logic [     IdWidth-1:0] rid_o,
    output logic [AxiDataWidth-1:0] rdata_o,
    output logic [             1:0] rresp_o,
    output logic                    rlast_o,

    // Offers into the group read arbiters
    output logic       [NumGroups-1:0]                    offer_valid_o,
    output logic       [NumGroups-1:0][TableIdxWidth-1:0] offer_entry_o,
    output dram_addr_t [NumGroups-1:0]                    offer_addr_o,
    input  logic       [NumGroups-1:0]                    grant_i,
    input  logic       [NumGroups-1:0][  RrbIdxWidth-1:0] grant_slot_i,

    // Lines written into the return buffers
    input logic [NumGroups-1:0]                    ready_valid_i,
    input logic [NumGroups-1:0][TableIdxWidth-1:0] ready_entry_i,
    input logic [NumGroups-1:0][  RrbIdxWidth-1:0] ready_slot_i,
    input logic [NumGroups-1:0]                    ready_slverr_i,

    // Return buffer read-out
    output logic [NumGroups-1:0]                  readout_req_o,
    output logic [NumGroups-1:0][RrbIdxWidth-1:0] readout_slot_o,
    input  logic [NumGroups-1:0]                  readout_grant_i,
    input  logic [NumGroups-1:0][  LineWidth-1:0] rrb_rd_data_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    logic [IdWidth-1:0]  id;
    logic [LenWidth-1:0] len;
    logic                shape_err;
  } ar_meta_t;

  // Outstanding reads, counted from AR to the last R beat
  logic [   CountWidth-1:0] outstanding_q;
  logic                     ar_take;
  logic                     free_valid;
  logic [TableIdxWidth-1:0] free_entry;

  assign arready_o = enable_i && (outstanding_q < CountWidth'(Depth));
  assign ar_take   = arvalid_i && arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(ar_take) - CountWidth'(free_valid);
    end
  end

  // Shape check, decoded in the same cycle by the first map stage
  ar_meta_t ar_meta;
  logic     shape_ok;

  assign shape_ok = line_shape_ok(arlen_i, arsize_i, arburst_i, araddr_i[LineOffsetBits-1:0]);
  assign ar_meta.id = arid_i;
  assign ar_meta.len = arlen_i;
  assign ar_meta.shape_err = !shape_ok;

  // Decode
  logic       map_valid;
  logic       map_group;
  dram_addr_t map_addr;
  logic       map_decerr;
  ar_meta_t   map_meta;

  sf_map #(
      .MetaWidth($bits(ar_meta_t))
  ) u_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pop_cfg_i  (pop_cfg_i),
      .map_cfg_i  (map_cfg_i),
      .valid_i    (ar_take),
      .line_addr_i(araddr_i[AxiAddrWidth-1:LineOffsetBits]),
      .meta_i     (ar_meta),
      .valid_o    (map_valid),
      .group_o    (map_group),
      .addr_o     (map_addr),
      .decerr_o   (map_decerr),
      .meta_o     (map_meta)
  );

  // Shape errors answer arlen + 1 beats, capacity errors the two beats of a line
  logic      insert_err;
  axi_resp_e insert_resp;

  assign insert_err  = map_meta.shape_err || map_decerr;
  assign insert_resp = map_meta.shape_err ? AXI_SLVERR : (map_decerr ? AXI_DECERR : AXI_OKAY);

  // Read table
  logic     [NumGroups-1:0]              cand_valid;
  rd_cand_t [NumGroups-1:0]              cand;
  logic     [NumGroups-1:0][IdWidth-1:0] cand_id;
  logic                                  head_err;
  rd_cand_t                              head;
  logic     [  IdWidth-1:0]              head_id;
  logic                                  move_err;
  logic                                  move;
  logic                                  credit;

  sf_host_rd_table #(
      .IdWidth(IdWidth),
      .Depth  (Depth)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_id_i   (arid_i),
      .insert_valid_i(map_valid),
      .insert_id_i   (map_meta.id),
      .insert_group_i(map_group),
      .insert_addr_i (map_addr),
      .insert_err_i  (insert_err),
      .insert_resp_i (insert_resp),
      .insert_len_i  (map_meta.shape_err ? map_meta.len : LenWidth'(BeatsPerLine - 1)),
      .offer_valid_o (offer_valid_o),
      .offer_entry_o (offer_entry_o),
      .offer_addr_o  (offer_addr_o),
      .grant_i       (grant_i),
      .grant_slot_i  (grant_slot_i),
      .ready_valid_i (ready_valid_i),
      .ready_entry_i (ready_entry_i),
      .ready_slot_i  (ready_slot_i),
      .ready_slverr_i(ready_slverr_i),
      .cand_valid_o  (cand_valid),
      .cand_o        (cand),
      .cand_id_o     (cand_id),
      .head_err_o    (head_err),
      .head_o        (head),
      .head_id_o     (head_id),
      .move_i        (readout_grant_i),
      .move_err_i    (move_err),
      .free_valid_i  (free_valid),
      .free_entry_i  (free_entry)
  );

  // Error reads move on their own from the head, lines wait for their group to read them out.
  // Both groups may be asked in one cycle, and sf_host keeps them from granting the same port.
  rd_cand_t               moved;
  logic     [IdWidth-1:0] moved_id;

  for (genvar g = 0; g < NumGroups; g++) begin : g_readout
    assign readout_req_o[g]  = cand_valid[g] && !head_err && credit;
    assign readout_slot_o[g] = cand[g].slot;
  end
  assign move_err = head_err && credit;
  assign move     = move_err || (|readout_grant_i);

  always_comb begin
    moved    = head;
    moved_id = head_id;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (readout_grant_i[g]) begin
        moved    = cand[g];
        moved_id = cand_id[g];
      end
    end
  end

  // The slot went out with the read-out request
  logic unused_moved_slot;
  assign unused_moved_slot = ^moved.slot;

  sf_host_rd_out #(
      .IdWidth(IdWidth)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .move_i       (move),
      .move_entry_i (moved.entry),
      .move_group_i (moved.group),
      .move_err_i   (moved.err),
      .move_resp_i  (moved.resp),
      .move_len_i   (moved.len),
      .move_id_i    (moved_id),
      .credit_o     (credit),
      .rrb_rd_data_i(rrb_rd_data_i),
      .rvalid_o     (rvalid_o),
      .rready_i     (rready_i),
      .rid_o        (rid_o),
      .rdata_o      (rdata_o),
      .rresp_o      (rresp_o),
      .rlast_o      (rlast_o),
      .free_valid_o (free_valid),
      .free_entry_o (free_entry)
  );

  `SF_ASSERT(ReadsInRange, outstanding_q <= CountWidth'(Depth), clk_i, rst_ni)
  `SF_ASSERT_NEVER(ReadoutGrantUnasked, (readout_grant_i & ~readout_req_o) != '0, clk_i, rst_ni)
  `SF_ASSERT(ReadoutGrantOne, $onehot0(readout_grant_i), clk_i, rst_ni)
  `SF_COVER(ReadError, map_valid && insert_err, clk_i, rst_ni)
  `SF_COVER(ReadsFull, outstanding_q == CountWidth'(Depth), clk_i, rst_ni)

endmodule
