// Read table of one port: Depth entries (128 in the product), each held from its decode until its last R beat.
// Reads with one ID are chained twice, once in acceptance order for return and once over the
// reads that need a group for dispatch. A read may move to a group offer only when its dispatch
// predecessor is offered, and the offer is held until that predecessor holds a slot, so an older
// read always owns its slot first. Return order works the same way through a two-entry queue of
// reads whose lines are ready.
`include "sf_assert.svh"

module sf_host_rd_table
  import sf_pkg::*;
  import sf_host_pkg::*;
#(
    parameter int unsigned IdWidth = AxiIdWidthDflt,
    parameter int unsigned Depth   = PortReadDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // AR ID in its handshake cycle, and the decoded read a cycle later
    input logic       [ IdWidth-1:0] lookup_id_i,
    input logic                      insert_valid_i,
    input logic       [ IdWidth-1:0] insert_id_i,
    input logic                      insert_group_i,
    input dram_addr_t                insert_addr_i,
    input logic                      insert_err_i,
    input axi_resp_e                 insert_resp_i,
    input logic       [LenWidth-1:0] insert_len_i,

    // Offers into the groups
    output logic       [NumGroups-1:0]                    offer_valid_o,
    output logic       [NumGroups-1:0][TableIdxWidth-1:0] offer_entry_o,
    output dram_addr_t [NumGroups-1:0]                    offer_addr_o,
    input  logic       [NumGroups-1:0]                    grant_i,
    input  logic       [NumGroups-1:0][  RrbIdxWidth-1:0] grant_slot_i,

    // Lines written into a return buffer
    input logic [NumGroups-1:0]                    ready_valid_i,
    input logic [NumGroups-1:0][TableIdxWidth-1:0] ready_entry_i,
    input logic [NumGroups-1:0][  RrbIdxWidth-1:0] ready_slot_i,
    input logic [NumGroups-1:0]                    ready_slverr_i,

    // Head of the return queue
    output logic                   cand_valid_o,
    output rd_cand_t               cand_o,
    output logic     [IdWidth-1:0] cand_id_o,
    input  logic                   move_i,

    // Last R beat accepted
    input logic                     free_valid_i,
    input logic [TableIdxWidth-1:0] free_entry_i
);

  localparam int unsigned IdxWidth = TableIdxWidth;
  localparam int unsigned QueueDepth = 2;

  typedef struct packed {
    logic                valid;
    logic                hold;
    logic [IdxWidth-1:0] entry;
    logic [IdxWidth-1:0] prev;
    dram_addr_t          addr;
  } offer_t;

  typedef struct packed {
    rd_cand_t           cand;
    logic [IdWidth-1:0] id;
  } queue_entry_t;

  // Entry state
  logic [Depth-1:0] valid_d, valid_q;
  logic [Depth-1:0] group_d, group_q;
  logic [Depth-1:0] err_d, err_q;
  logic [Depth-1:0] offered_d, offered_q;
  logic [Depth-1:0] granted_d, granted_q;
  logic [Depth-1:0] wait_d, wait_q;
  logic [Depth-1:0] hold_d, hold_q;
  logic [Depth-1:0] ready_d, ready_q;
  logic [Depth-1:0] rsel_d, rsel_q;
  logic [Depth-1:0] rwait_d, rwait_q;
  logic [Depth-1:0] dtail_d, dtail_q;
  logic [Depth-1:0] rtail_d, rtail_q;
  logic [Depth-1:0] dnext_valid_d, dnext_valid_q;
  logic [Depth-1:0] rnext_valid_d, rnext_valid_q;

  logic [Depth-1:0][IdxWidth-1:0] dnext_d, dnext_q;
  logic [Depth-1:0][IdxWidth-1:0] dprev_d, dprev_q;
  logic [Depth-1:0][IdxWidth-1:0] rnext_d, rnext_q;
  logic [Depth-1:0][RrbIdxWidth-1:0] slot_d, slot_q;
  logic [Depth-1:0][IdWidth-1:0] id_d, id_q;
  dram_addr_t [Depth-1:0] addr_d, addr_q;
  axi_resp_e [Depth-1:0] resp_d, resp_q;
  logic [Depth-1:0][LenWidth-1:0] len_d, len_q;

  // Offers and return queue
  offer_t [NumGroups-1:0] offer_d, offer_q;

  queue_entry_t [QueueDepth-1:0] queue_d, queue_q;
  logic queue_head_d, queue_head_q;
  logic queue_tail_d, queue_tail_q;
  logic [1:0] queue_count_d, queue_count_q;

  // Free entry for the next insert
  logic [   Depth-1:0] entry_free;
  logic                cand_entry_valid;
  logic [IdxWidth-1:0] cand_entry;

  sf_host_free #(
      .Depth   (Depth),
      .IdxWidth(IdxWidth)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (insert_valid_i),
      .release_valid_i(free_valid_i),
      .release_idx_i  (free_entry_i),
      .cand_valid_o   (cand_entry_valid),
      .cand_idx_o     (cand_entry),
      .free_o         (entry_free)
  );

  // Tail lookup by ID, one cycle ahead of the insert while the address is decoded. The tails
  // then move by the insert and the free of this cycle, which we apply to the registered hits.
  logic [Depth-1:0] id_match;
  logic [Depth-1:0] freed;
  logic [Depth-1:0] cand_onehot;
  logic             same_id;
  logic [Depth-1:0] dtail_hit_d, dtail_hit_q;
  logic [Depth-1:0] rtail_hit_d, rtail_hit_q;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      id_match[i]    = id_q[i] == lookup_id_i;
      freed[i]       = free_valid_i && (free_entry_i == IdxWidth'(i));
      cand_onehot[i] = cand_entry == IdxWidth'(i);
    end
    same_id     = insert_valid_i && (insert_id_i == lookup_id_i);
    dtail_hit_d = valid_q & dtail_q & id_match & ~freed;
    rtail_hit_d = valid_q & rtail_q & id_match & ~freed;
    if (same_id && !insert_err_i) begin
      dtail_hit_d = cand_onehot;
    end
    if (same_id) begin
      rtail_hit_d = cand_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dtail_hit_q <= '0;
      rtail_hit_q <= '0;
    end else begin
      dtail_hit_q <= dtail_hit_d;
      rtail_hit_q <= rtail_hit_d;
    end
  end

  // Direct lookup, for the check of the registered one only
  function automatic logic [Depth-1:0] tails_of(input logic [Depth-1:0] tail,
                                                input logic [IdWidth-1:0] id);
    logic [Depth-1:0] hit;
    for (int unsigned i = 0; i < Depth; i++) begin
      hit[i] = valid_q[i] && tail[i] && (id_q[i] == id);
    end
    return hit;
  endfunction

  logic [   Depth-1:0] dtail_hit;
  logic [   Depth-1:0] rtail_hit;
  logic                dtail_found;
  logic                rtail_found;
  logic [IdxWidth-1:0] dtail_idx;
  logic [IdxWidth-1:0] rtail_idx;
  logic                dtail_offered;
  logic                dtail_granted;
  logic                rtail_rsel;

  assign dtail_hit     = dtail_hit_q;
  assign rtail_hit     = rtail_hit_q;
  assign dtail_found   = |dtail_hit;
  assign rtail_found   = |rtail_hit;
  assign dtail_offered = |(dtail_hit & offered_q);
  assign dtail_granted = |(dtail_hit & granted_q);
  assign rtail_rsel    = |(rtail_hit & rsel_q);

  sf_onehot_enc #(
      .N       (Depth),
      .IdxWidth(IdxWidth)
  ) u_dtail_enc (
      .onehot_i(dtail_hit),
      .idx_o   (dtail_idx)
  );

  sf_onehot_enc #(
      .N       (Depth),
      .IdxWidth(IdxWidth)
  ) u_rtail_enc (
      .onehot_i(rtail_hit),
      .idx_o   (rtail_idx)
  );

  // Dispatch picks, one per group. A new read whose dispatch predecessor already holds a slot
  // goes straight into a free offer register when the pick has nothing else for that group.
  logic [NumGroups-1:0][   Depth-1:0] disp_req;
  logic [NumGroups-1:0]               disp_valid;
  logic [NumGroups-1:0][IdxWidth-1:0] disp_idx;
  logic [NumGroups-1:0]               can_load;
  logic [NumGroups-1:0]               load;
  logic                               insert_free;
  logic [NumGroups-1:0]               insert_load;

  assign insert_free = insert_valid_i && !insert_err_i && (!dtail_found || dtail_granted);

  for (genvar g = 0; g < NumGroups; g++) begin : g_disp
    assign disp_req[g] = valid_q & ~err_q & ~offered_q & ~wait_q & ((g == 0) ? ~group_q : group_q);
    assign can_load[g] = !offer_q[g].valid || grant_i[g];
    assign load[g] = can_load[g] && disp_valid[g];
    assign insert_load[g] = can_load[g] && !disp_valid[g] && insert_free
                          && (insert_group_i == (g != 0));

    sf_host_pick #(
        .N       (Depth),
        .IdxWidth(IdxWidth)
    ) u_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (disp_req[g]),
        .advance_i(load[g]),
        .valid_o  (disp_valid[g]),
        .idx_o    (disp_idx[g])
    );
  end

  // Return pick. A line written in this cycle whose return predecessor has left goes straight
  // into the return queue when the pick has nothing, group 0 first.
  logic [    Depth-1:0] ret_req;
  logic                 ret_valid;
  logic [ IdxWidth-1:0] ret_idx;
  logic                 queue_room;
  logic [NumGroups-1:0] ready_direct;
  logic                 direct;
  logic                 direct_group;
  logic [ IdxWidth-1:0] direct_idx;
  logic                 push;
  logic [ IdxWidth-1:0] push_idx;

  assign ret_req    = valid_q & ready_q & ~rsel_q & ~rwait_q;
  assign queue_room = (queue_count_q < 2'(QueueDepth));

  for (genvar g = 0; g < NumGroups; g++) begin : g_direct
    assign ready_direct[g] = ready_valid_i[g] && !rwait_q[ready_entry_i[g]];
  end

  assign direct       = queue_room && !ret_valid && (|ready_direct);
  assign direct_group = !ready_direct[0];
  assign direct_idx   = ready_entry_i[direct_group];
  assign push         = (queue_room && ret_valid) || direct;
  assign push_idx     = direct ? direct_idx : ret_idx;

  sf_host_pick #(
      .N       (Depth),
      .IdxWidth(IdxWidth)
  ) u_ret_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ret_req),
      .advance_i(push && !direct),
      .valid_o  (ret_valid),
      .idx_o    (ret_idx)
  );

  // A predecessor taking its slot in this cycle
  function automatic logic granted_now(input logic [NumGroups-1:0] grant,
                                       input offer_t [NumGroups-1:0] offer,
                                       input logic [IdxWidth-1:0] entry);
    logic hit;
    hit = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      hit |= grant[g] && (offer[g].entry == entry);
    end
    return hit;
  endfunction

  logic insert_offered_now;
  logic insert_granted_now;
  logic insert_rsel_now;

  always_comb begin
    insert_offered_now = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      insert_offered_now |= load[g] && (disp_idx[g] == dtail_idx);
    end
    insert_granted_now = granted_now(grant_i, offer_q, dtail_idx);
    insert_rsel_now    = push && (push_idx == rtail_idx);
  end

  // Next state of the entries
  always_comb begin
    valid_d       = valid_q;
    group_d       = group_q;
    err_d         = err_q;
    offered_d     = offered_q;
    granted_d     = granted_q;
    wait_d        = wait_q;
    hold_d        = hold_q;
    ready_d       = ready_q;
    rsel_d        = rsel_q;
    rwait_d       = rwait_q;
    dtail_d       = dtail_q;
    rtail_d       = rtail_q;
    dnext_valid_d = dnext_valid_q;
    rnext_valid_d = rnext_valid_q;
    dnext_d       = dnext_q;
    dprev_d       = dprev_q;
    rnext_d       = rnext_q;
    slot_d        = slot_q;
    id_d          = id_q;
    addr_d        = addr_q;
    resp_d        = resp_q;
    len_d         = len_q;

    // Offers loaded, so the dispatch successor may follow from the next cycle
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (load[g]) begin
        offered_d[disp_idx[g]] = 1'b1;
        if (dnext_valid_q[disp_idx[g]]) begin
          wait_d[dnext_q[disp_idx[g]]] = 1'b0;
        end
      end
    end

    // Slots granted, which releases the hold on the dispatch successor
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (grant_i[g]) begin
        granted_d[offer_q[g].entry] = 1'b1;
        slot_d[offer_q[g].entry]    = grant_slot_i[g];
        if (dnext_valid_q[offer_q[g].entry]) begin
          hold_d[dnext_q[offer_q[g].entry]] = 1'b0;
        end
      end
    end

    // Lines ready in a return buffer
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (ready_valid_i[g]) begin
        ready_d[ready_entry_i[g]] = 1'b1;
        resp_d[ready_entry_i[g]]  = ready_slverr_i[g] ? AXI_SLVERR : AXI_OKAY;
      end
    end

    // Return queue push, which releases the return successor
    if (push) begin
      rsel_d[push_idx] = 1'b1;
      if (rnext_valid_q[push_idx]) begin
        rwait_d[rnext_q[push_idx]] = 1'b0;
      end
    end

    // Entry done
    if (free_valid_i) begin
      valid_d[free_entry_i] = 1'b0;
      dtail_d[free_entry_i] = 1'b0;
      rtail_d[free_entry_i] = 1'b0;
    end

    // Insert, linked behind the youngest reads with its ID
    if (insert_valid_i) begin
      valid_d[cand_entry]       = 1'b1;
      group_d[cand_entry]       = insert_group_i;
      err_d[cand_entry]         = insert_err_i;
      id_d[cand_entry]          = insert_id_i;
      addr_d[cand_entry]        = insert_addr_i;
      resp_d[cand_entry]        = insert_resp_i;
      len_d[cand_entry]         = insert_len_i;
      slot_d[cand_entry]        = '0;
      rsel_d[cand_entry]        = 1'b0;
      dnext_valid_d[cand_entry] = 1'b0;
      rnext_valid_d[cand_entry] = 1'b0;
      dprev_d[cand_entry]       = dtail_idx;

      if (insert_err_i) begin
        offered_d[cand_entry] = 1'b1;
        granted_d[cand_entry] = 1'b1;
        ready_d[cand_entry]   = 1'b1;
        wait_d[cand_entry]    = 1'b0;
        hold_d[cand_entry]    = 1'b0;
        dtail_d[cand_entry]   = 1'b0;
      end else begin
        offered_d[cand_entry] = |insert_load;
        granted_d[cand_entry] = 1'b0;
        ready_d[cand_entry]   = 1'b0;
        wait_d[cand_entry]    = dtail_found && !dtail_offered && !insert_offered_now;
        hold_d[cand_entry]    = dtail_found && !dtail_granted && !insert_granted_now;
        dtail_d[cand_entry]   = 1'b1;
        for (int unsigned i = 0; i < Depth; i++) begin
          if (dtail_hit[i]) begin
            dnext_valid_d[i] = 1'b1;
            dnext_d[i]       = cand_entry;
            dtail_d[i]       = 1'b0;
          end
        end
      end

      rwait_d[cand_entry] = rtail_found && !rtail_rsel && !insert_rsel_now;
      rtail_d[cand_entry] = 1'b1;
      for (int unsigned i = 0; i < Depth; i++) begin
        if (rtail_hit[i]) begin
          rnext_valid_d[i] = 1'b1;
          rnext_d[i]       = cand_entry;
          rtail_d[i]       = 1'b0;
        end
      end
    end
  end

  // Control flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      group_q       <= '0;
      err_q         <= '0;
      offered_q     <= '0;
      granted_q     <= '0;
      wait_q        <= '0;
      hold_q        <= '0;
      ready_q       <= '0;
      rsel_q        <= '0;
      rwait_q       <= '0;
      dtail_q       <= '0;
      rtail_q       <= '0;
      dnext_valid_q <= '0;
      rnext_valid_q <= '0;
      dnext_q       <= '0;
      dprev_q       <= '0;
      rnext_q       <= '0;
      slot_q        <= '0;
      resp_q        <= '0;
      len_q         <= '0;
    end else begin
      valid_q       <= valid_d;
      group_q       <= group_d;
      err_q         <= err_d;
      offered_q     <= offered_d;
      granted_q     <= granted_d;
      wait_q        <= wait_d;
      hold_q        <= hold_d;
      ready_q       <= ready_d;
      rsel_q        <= rsel_d;
      rwait_q       <= rwait_d;
      dtail_q       <= dtail_d;
      rtail_q       <= rtail_d;
      dnext_valid_q <= dnext_valid_d;
      rnext_valid_q <= rnext_valid_d;
      dnext_q       <= dnext_d;
      dprev_q       <= dprev_d;
      rnext_q       <= rnext_d;
      slot_q        <= slot_d;
      resp_q        <= resp_d;
      len_q         <= len_d;
    end
  end

  // ID and address are only read behind a valid entry
  always_ff @(posedge clk_i) begin
    id_q   <= id_d;
    addr_q <= addr_d;
  end

  // Offers
  always_comb begin
    offer_d = offer_q;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (load[g]) begin
        offer_d[g].valid = 1'b1;
        offer_d[g].entry = disp_idx[g];
        offer_d[g].prev = dprev_q[disp_idx[g]];
        offer_d[g].addr = addr_q[disp_idx[g]];
        offer_d[g].hold = hold_q[disp_idx[g]] &&
            !granted_now(grant_i, offer_q, dprev_q[disp_idx[g]]);
      end else if (insert_load[g]) begin
        offer_d[g].valid = 1'b1;
        offer_d[g].entry = cand_entry;
        offer_d[g].prev  = dtail_idx;
        offer_d[g].addr  = insert_addr_i;
        offer_d[g].hold  = 1'b0;
      end else if (grant_i[g]) begin
        offer_d[g].valid = 1'b0;
        offer_d[g].hold  = 1'b0;
      end else if (offer_q[g].hold && granted_now(grant_i, offer_q, offer_q[g].prev)) begin
        offer_d[g].hold = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else begin
      offer_q <= offer_d;
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_offer_out
    assign offer_valid_o[g] = offer_q[g].valid && !offer_q[g].hold;
    assign offer_entry_o[g] = offer_q[g].entry;
    assign offer_addr_o[g]  = offer_q[g].addr;
  end

  // Return queue
  always_comb begin
    queue_d       = queue_q;
    queue_head_d  = queue_head_q;
    queue_tail_d  = queue_tail_q;
    queue_count_d = queue_count_q;
    // A direct line is never an error read and always has the two beats of a line
    if (direct) begin
      queue_d[queue_tail_q].cand.entry = direct_idx;
      queue_d[queue_tail_q].cand.group = direct_group;
      queue_d[queue_tail_q].cand.err   = 1'b0;
      queue_d[queue_tail_q].cand.slot  = ready_slot_i[direct_group];
      queue_d[queue_tail_q].cand.resp  = ready_slverr_i[direct_group] ? AXI_SLVERR : AXI_OKAY;
      queue_d[queue_tail_q].cand.len   = LenWidth'(BeatsPerLine - 1);
      queue_d[queue_tail_q].id         = id_q[direct_idx];
    end else if (push) begin
      queue_d[queue_tail_q].cand.entry = ret_idx;
      queue_d[queue_tail_q].cand.group = group_q[ret_idx];
      queue_d[queue_tail_q].cand.err   = err_q[ret_idx];
      queue_d[queue_tail_q].cand.slot  = slot_q[ret_idx];
      queue_d[queue_tail_q].cand.resp  = resp_q[ret_idx];
      queue_d[queue_tail_q].cand.len   = len_q[ret_idx];
      queue_d[queue_tail_q].id         = id_q[ret_idx];
    end
    if (push) begin
      queue_tail_d = !queue_tail_q;
    end
    if (move_i) begin
      queue_head_d = !queue_head_q;
    end
    queue_count_d = queue_count_q + 2'(push) - 2'(move_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_head_q  <= 1'b0;
      queue_tail_q  <= 1'b0;
      queue_count_q <= '0;
    end else begin
      queue_q       <= queue_d;
      queue_head_q  <= queue_head_d;
      queue_tail_q  <= queue_tail_d;
      queue_count_q <= queue_count_d;
    end
  end

  assign cand_valid_o = (queue_count_q != '0);
  assign cand_o       = queue_q[queue_head_q].cand;
  assign cand_id_o    = queue_q[queue_head_q].id;

  // Checks
  `SF_ASSERT_NEVER(InsertWithoutEntry, insert_valid_i && !cand_entry_valid, clk_i, rst_ni)
  `SF_ASSERT_NEVER(InsertIntoValid, insert_valid_i && valid_q[cand_entry], clk_i, rst_ni)
  `SF_ASSERT_NEVER(FreeListValid, (entry_free & valid_q) != '0, clk_i, rst_ni)
  `SF_ASSERT_NEVER(FreeInvalid, free_valid_i && !valid_q[free_entry_i], clk_i, rst_ni)
  `SF_ASSERT_NEVER(FreeNotReturned, free_valid_i && !rsel_q[free_entry_i], clk_i, rst_ni)
  `SF_ASSERT(DispatchTailLookup, !insert_valid_i || dtail_hit == tails_of(dtail_q, insert_id_i),
             clk_i, rst_ni)
  `SF_ASSERT(ReturnTailLookup, !insert_valid_i || rtail_hit == tails_of(rtail_q, insert_id_i),
             clk_i, rst_ni)
  `SF_ASSERT(DispatchTailUnique, $onehot0(dtail_hit), clk_i, rst_ni)
  `SF_ASSERT(ReturnTailUnique, $onehot0(rtail_hit), clk_i, rst_ni)
  `SF_ASSERT_NEVER(MoveEmpty, move_i && (queue_count_q == '0), clk_i, rst_ni)
  `SF_ASSERT(QueueCountInRange, queue_count_q <= 2'(QueueDepth), clk_i, rst_ni)
  `SF_ASSERT_NEVER(ReturnBeforeReady, push && !direct && !ready_q[ret_idx], clk_i, rst_ni)
  `SF_ASSERT_NEVER(DirectErrorRead, direct && err_q[direct_idx], clk_i, rst_ni)
  `SF_ASSERT_NEVER(DirectWrongSlot, direct && (slot_q[direct_idx] != ready_slot_i[direct_group]),
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(InsertLoadTwice, insert_load == '1, clk_i, rst_ni)

  for (genvar g = 0; g < NumGroups; g++) begin : g_check
    `SF_ASSERT_NEVER(ReadyUngranted, ready_valid_i[g] && !granted_q[ready_entry_i[g]], clk_i,
                     rst_ni)
    `SF_ASSERT_NEVER(ReadyTwice, ready_valid_i[g] && ready_q[ready_entry_i[g]], clk_i, rst_ni)
    `SF_ASSERT_NEVER(GrantWithoutOffer, grant_i[g] && !offer_valid_o[g], clk_i, rst_ni)
    `SF_ASSERT_NEVER(OfferPassesOlder, offer_valid_o[g] && hold_q[offer_q[g].entry], clk_i, rst_ni)
  end

  `SF_COVER(OfferHeld, offer_q[0].valid && offer_q[0].hold, clk_i, rst_ni)
  `SF_COVER(TwoOffers, offer_valid_o[0] && offer_valid_o[1], clk_i, rst_ni)
  `SF_COVER(InsertIntoOffer, |insert_load, clk_i, rst_ni)
  `SF_COVER(ReadyIntoQueue, direct, clk_i, rst_ni)

endmodule
