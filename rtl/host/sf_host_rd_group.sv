// Read side of one group: slot allocation, the read arbiter and the read return buffer.
// The arbiter passes one offered read per cycle to the scheduler, with the free slot that it
// takes, while its port is under its floor or under its cap with a pooled slot free. The data
// path writes each line into its slot, and the read-out arbiter moves one line per cycle to the
// port whose return queue wants it.
`include "sf_assert.svh"

module sf_host_rd_group
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned Depth = RrbDepth
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [NumPorts-1:0][7:0] floor_i,
    input logic [NumPorts-1:0][7:0] cap_i,

    // Offers from the ports
    input  logic       [   NumPorts-1:0]                    offer_valid_i,
    input  logic       [   NumPorts-1:0][TableIdxWidth-1:0] offer_entry_i,
    input  dram_addr_t [   NumPorts-1:0]                    offer_addr_i,
    output logic       [   NumPorts-1:0]                    grant_o,
    output logic       [RrbIdxWidth-1:0]                    grant_slot_o,

    // Scheduler
    output logic         rd_req_valid_o,
    output host_rd_req_t rd_req_o,
    input  logic         rd_req_ready_i,

    // Return buffer write from the data path
    input logic                         rrb_wr_valid_i,
    input rd_ret_meta_t                 rrb_wr_meta_i,
    input logic         [LineWidth-1:0] rrb_wr_data_i,

    // Line ready, to its port
    output logic [     NumPorts-1:0] ready_valid_o,
    output logic [TableIdxWidth-1:0] ready_entry_o,
    output logic [  RrbIdxWidth-1:0] ready_slot_o,
    output logic                     ready_slverr_o,

    // Read-out into the output stages
    input  logic [ NumPorts-1:0]                  readout_req_i,
    input  logic [ NumPorts-1:0][RrbIdxWidth-1:0] readout_slot_i,
    output logic [ NumPorts-1:0]                  readout_grant_o,
    output logic [LineWidth-1:0]                  rrb_rd_data_o
);

  localparam int unsigned HeldWidth = RrbIdxWidth + 1;
  localparam int unsigned ReserveWidth = HeldWidth + PortIdxWidth;
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef struct packed {
    logic [PortIdxWidth-1:0]  port;
    logic [TableIdxWidth-1:0] entry;
  } owner_t;

  // Slots
  logic                   slot_valid;
  logic [RrbIdxWidth-1:0] slot;
  logic                   req_take;
  logic                   readout;
  logic [RrbIdxWidth-1:0] readout_slot;
  logic [      Depth-1:0] slot_free;

  sf_host_free #(
      .Depth   (Depth),
      .IdxWidth(RrbIdxWidth)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (req_take),
      .release_valid_i(readout),
      .release_idx_i  (readout_slot),
      .cand_valid_o   (slot_valid),
      .cand_idx_o     (slot),
      .free_o         (slot_free)
  );

  // Floors and caps, clamped to the slot count
  function automatic logic [HeldWidth-1:0] clamp(input logic [7:0] value);
    return ({1'b0, value} > 9'(Depth)) ? HeldWidth'(Depth) : value;
  endfunction

  logic [NumPorts-1:0][HeldWidth-1:0] floor_d, floor_q;
  logic [NumPorts-1:0][HeldWidth-1:0] limit_d, limit_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_limit
    logic [HeldWidth-1:0] cap;
    assign cap        = clamp(cap_i[p]);
    assign floor_d[p] = clamp(floor_i[p]);
    assign limit_d[p] = (cap > floor_d[p]) ? cap : floor_d[p];
  end

  // Slot counts, all registered
  logic [NumPorts-1:0][HeldWidth-1:0] held_d, held_q;
  logic [HeldWidth-1:0] free_d, free_q;
  logic [NumPorts-1:0][ReserveWidth-1:0] others_d, others_q;
  logic [    NumPorts-1:0] allowed;
  logic [PortIdxWidth-1:0] readout_port;

  for (genvar p = 0; p < NumPorts; p++) begin : g_allowed
    assign allowed[p] = (held_q[p] < floor_q[p])
        || ((held_q[p] < limit_q[p]) && (ReserveWidth'(free_q) > others_q[p]));
  end

  // Dispatch arbiter, held on its choice while the scheduler stalls
  logic [    NumPorts-1:0] disp_req;
  logic [PortIdxWidth-1:0] disp_idx;
  logic                    disp_valid;
  logic                    lock_q;
  logic [PortIdxWidth-1:0] lock_port_q;
  logic [PortIdxWidth-1:0] req_port;

  assign disp_req = offer_valid_i & allowed;

  sf_host_pick #(
      .N(NumPorts)
  ) u_disp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (disp_req),
      .advance_i(rd_req_valid_o && !lock_q),
      .valid_o  (disp_valid),
      .idx_o    (disp_idx)
  );

  assign req_port       = lock_q ? lock_port_q : disp_idx;
  assign rd_req_valid_o = slot_valid && (lock_q || disp_valid);
  assign rd_req_o.addr  = offer_addr_i[req_port];
  assign rd_req_o.slot  = slot;
  assign rd_req_o.port  = req_port;
  assign req_take       = rd_req_valid_o && rd_req_ready_i;
  assign grant_slot_o   = slot;

  always_comb begin
    grant_o = '0;
    if (req_take) begin
      grant_o[req_port] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_port_q <= '0;
    end else begin
      lock_q      <= rd_req_valid_o && !rd_req_ready_i;
      lock_port_q <= req_port;
    end
  end

  // Owner of every slot
  owner_t [Depth-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else if (req_take) begin
      owner_q[slot].port  <= req_port;
      owner_q[slot].entry <= offer_entry_i[req_port];
    end
  end

  // Line written: tell its port in the same cycle
  owner_t wr_owner;

  assign wr_owner       = owner_q[rrb_wr_meta_i.tag.slot];
  assign ready_entry_o  = wr_owner.entry;
  assign ready_slot_o   = rrb_wr_meta_i.tag.slot[RrbIdxWidth-1:0];
  assign ready_slverr_o = rrb_wr_meta_i.slverr;

  always_comb begin
    ready_valid_o = '0;
    if (rrb_wr_valid_i) begin
      ready_valid_o[wr_owner.port] = 1'b1;
    end
  end

  // Read-out arbiter
  logic readout_valid;

  sf_host_pick #(
      .N(NumPorts)
  ) u_readout_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (readout_req_i),
      .advance_i(1'b1),
      .valid_o  (readout_valid),
      .idx_o    (readout_port)
  );

  always_comb begin
    readout_grant_o = '0;
    if (readout_valid) begin
      readout_grant_o[readout_port] = 1'b1;
    end
  end

  assign readout      = readout_valid;
  assign readout_slot = readout_slot_i[readout_port];

  // Held counts. A grant below the floor spends one of its port's reserved slots, and a read-out
  // at or below the floor gives one back. Only the held-back sum of the other ports changes late
  // in the cycle, so it is built early from the old counts and adjusted by one at the end.
  logic [    NumPorts-1:0]                   grow;
  logic [    NumPorts-1:0]                   shrink;
  logic [    NumPorts-1:0]                   spend;
  logic [    NumPorts-1:0]                   refund;
  logic [    NumPorts-1:0][ReserveWidth-1:0] unused;
  logic [ReserveWidth-1:0]                   reserve;

  always_comb begin
    reserve = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      grow[p]   = grant_o[p] && !readout_grant_o[p];
      shrink[p] = readout_grant_o[p] && !grant_o[p];
      held_d[p] = held_q[p] + HeldWidth'(grow[p]) - HeldWidth'(shrink[p]);
      unused[p] = (held_q[p] < floor_d[p]) ? ReserveWidth'(floor_d[p] - held_q[p]) : '0;
      spend[p]  = grow[p] && (held_q[p] < floor_d[p]);
      refund[p] = shrink[p] && (held_q[p] <= floor_d[p]);
      reserve   = reserve + unused[p];
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_others
    logic [ReserveWidth-1:0] base;
    logic                    spent;
    logic                    refunded;
    logic [             1:0] change;

    assign base     = reserve - unused[p];
    assign spent    = |(spend & ~(NumPorts'(1'b1) << p));
    assign refunded = |(refund & ~(NumPorts'(1'b1) << p));
    assign change   = {spent, refunded};

    always_comb begin
      case (change)
        2'b10:   others_d[p] = base - ReserveWidth'(1'b1);
        2'b01:   others_d[p] = base + ReserveWidth'(1'b1);
        default: others_d[p] = base;
      endcase
    end
  end

  assign free_d = free_q - HeldWidth'(req_take) + HeldWidth'(readout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q  <= '0;
      limit_q  <= '0;
      held_q   <= '0;
      free_q   <= HeldWidth'(Depth);
      others_q <= '0;
    end else begin
      floor_q  <= floor_d;
      limit_q  <= limit_d;
      held_q   <= held_d;
      free_q   <= free_d;
      others_q <= others_d;
    end
  end

  // Read return buffer
  sf_ram_1r1w #(
      .Width(LineWidth),
      .Depth(Depth)
  ) u_rrb (
      .clk_i  (clk_i),
      .we_i   (rrb_wr_valid_i),
      .waddr_i(rrb_wr_meta_i.tag.slot[AddrWidth-1:0]),
      .wdata_i(rrb_wr_data_i),
      .re_i   (readout),
      .raddr_i(readout_slot[AddrWidth-1:0]),
      .rdata_o(rrb_rd_data_o)
  );

  // Checks
`ifndef SYNTHESIS
  // Observation points: what became of this cycle's read enqueue slot, and the free slots
  /* verilator lint_off UNUSEDSIGNAL */
  int obs_slots_free;
  bit obs_enq_sent;
  bit obs_enq_stall;
  bit obs_enq_no_slot;
  bit obs_enq_quota;
  bit obs_enq_no_offer;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    obs_slots_free   = int'(free_q);
    obs_enq_sent     = req_take;
    obs_enq_stall    = rd_req_valid_o && !rd_req_ready_i;
    obs_enq_no_slot  = !rd_req_valid_o && (|offer_valid_i) && !slot_valid;
    obs_enq_quota    = !rd_req_valid_o && (|offer_valid_i) && slot_valid;
    obs_enq_no_offer = !rd_req_valid_o && !(|offer_valid_i);
  end

  // Raising a floor or lowering a cap while slots are held can leave the counts outside the rule
  // until the holders drain, so the slot rules below are checked only while the settings have not
  // moved that way since the group was last empty.
  logic                    settled_q;
  logic [ReserveWidth-1:0] held_sum;
  logic [ReserveWidth-1:0] reserved;
  logic [ReserveWidth-1:0] floor_sum;
  logic                    tightened;

  always_comb begin
    held_sum  = '0;
    reserved  = '0;
    floor_sum = '0;
    tightened = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      held_sum = held_sum + ReserveWidth'(held_q[p]);
      reserved = reserved + ((held_q[p] < floor_q[p]) ? ReserveWidth'(floor_q[p] - held_q[p]) : '0);
      floor_sum = floor_sum + ReserveWidth'(floor_q[p]);
      tightened = tightened || (floor_d[p] > floor_q[p]) || (limit_d[p] < limit_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b1;
    end else begin
      settled_q <= (held_d == '0) || (settled_q && !tightened);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_slot_checks
    logic [ReserveWidth-1:0] others;
    always_comb begin
      others = '0;
      for (int unsigned q = 0; q < NumPorts; q++) begin
        if (q != p) begin
          others = others + ((held_q[q] < floor_q[q]) ? ReserveWidth'(floor_q[q] - held_q[q]) : '0);
        end
      end
    end

    `SF_ASSERT(OthersExact, others_q[p] == others, clk_i, rst_ni)
    `SF_ASSERT(FloorFindsSlot,
               settled_q && (floor_sum <= ReserveWidth'(Depth)) && (held_q[p] < floor_q[p])
               |-> allowed[p] && (ReserveWidth'(free_q) > others_q[p]),
               clk_i, rst_ni)
    `SF_ASSERT(HeldWithinLimit, settled_q |-> held_q[p] <= limit_q[p], clk_i, rst_ni)
    `SF_COVER(PoolClosed, offer_valid_i[p] && (held_q[p] < limit_q[p]) && !allowed[p], clk_i,
              rst_ni)
  end

  `SF_ASSERT(FreeCount, ReserveWidth'(free_q) == ReserveWidth'(Depth) - held_sum, clk_i, rst_ni)
  `SF_ASSERT(FreeListCount, $countones(slot_free) + int'(slot_valid) == int'(free_q), clk_i, rst_ni)
  `SF_ASSERT(HeldWithinSlots, held_sum <= ReserveWidth'(Depth), clk_i, rst_ni)
  `SF_ASSERT(ReserveCovered,
             settled_q && (floor_sum <= ReserveWidth'(Depth)) |-> reserved <= ReserveWidth'(free_q),
             clk_i, rst_ni)
`endif

  `SF_ASSERT(ReqHeld, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o),
             clk_i, rst_ni)
  `SF_ASSERT(OfferAllowed, rd_req_valid_o && !lock_q |-> allowed[req_port], clk_i, rst_ni)
  `SF_ASSERT_NEVER(WriteMaintSlot, rrb_wr_valid_i && rrb_wr_meta_i.tag.maint, clk_i, rst_ni)
  `SF_ASSERT_NEVER(WriteFreeSlot,
                   rrb_wr_valid_i && slot_free[rrb_wr_meta_i.tag.slot[AddrWidth-1:0]], clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(ReadoutFreeSlot, readout && slot_free[readout_slot], clk_i, rst_ni)
  `SF_ASSERT_NEVER(GrantWithoutOffer, req_take && !offer_valid_i[req_port], clk_i, rst_ni)
  `SF_ASSERT_KNOWN(ReqValidKnown, rd_req_valid_o, clk_i, rst_ni)
  `SF_COVER(SlotsExhausted, !slot_valid && (|offer_valid_i), clk_i, rst_ni)
  `SF_COVER(CapReached, (|offer_valid_i) && !(|disp_req), clk_i, rst_ni)

endmodule
