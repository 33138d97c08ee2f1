// Read table of one port: Depth entries (128 in the product), each held from its decode until its last R beat.
// Reads with one ID are chained twice, once in acceptance order for return and once over the
// reads that need a group for dispatch. A read may move to a group offer only when its dispatch
// predecessor is offered, and the offer is held until that predecessor holds a slot, so an older
// read always owns its slot first. Ready reads enter a three-entry return queue after their
// return predecessor, and each group may read out the oldest line of the queue that has no
// older entry with its ID, so a line of one group never waits behind a line of the other.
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

    // Return queue: a line per group that may leave, and the head, which may be an error read
    output logic     [NumGroups-1:0]              cand_valid_o,
    output rd_cand_t [NumGroups-1:0]              cand_o,
    output logic     [NumGroups-1:0][IdWidth-1:0] cand_id_o,
    output logic                                  head_err_o,
    output rd_cand_t                              head_o,
    output logic     [  IdWidth-1:0]              head_id_o,
    input  logic     [NumGroups-1:0]              move_i,
    input  logic                                  move_err_i,

    // Last R beat accepted
    input logic                     free_valid_i,
    input logic [TableIdxWidth-1:0] free_entry_i
);

  localparam int unsigned IdxWidth = TableIdxWidth;
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned QueuePosWidth = $clog2(QueueDepth);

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
  logic [QueueCountWidth-1:0] queue_count_d, queue_count_q;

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
  assign queue_room = (queue_count_q < QueueCountWidth'(QueueDepth));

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

  // Return queue, kept in push order. A line may leave when no older entry has its ID, and each
  // group takes the oldest such line of its own. An error read leaves only from the head. Once a
  // line has left from behind the head, only the head is offered until it leaves, so a steady
  // stream of one group can't hold a line of the other group back for good.
  logic         [QueueDepth-1:0]                    queue_valid;
  logic         [QueueDepth-1:0]                    queue_free;
  logic         [ NumGroups-1:0][   QueueDepth-1:0] queue_group;
  logic         [ NumGroups-1:0][   QueueDepth-1:0] group_first;
  logic         [ NumGroups-1:0][QueuePosWidth-1:0] group_pos;
  logic         [QueueDepth-1:0]                    remove;
  queue_entry_t                                     new_entry;
  logic                                             head_passed_q;

  always_comb begin
    for (int unsigned q = 0; q < QueueDepth; q++) begin
      queue_valid[q] = QueueCountWidth'(q) < queue_count_q;
      queue_free[q]  = queue_valid[q] && !queue_q[q].cand.err;
      for (int unsigned o = 0; o < q; o++) begin
        if (queue_q[o].id == queue_q[q].id) begin
          queue_free[q] = 1'b0;
        end
      end
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned q = 0; q < QueueDepth; q++) begin
        queue_group[g][q] = queue_free[q] && (queue_q[q].cand.group == (g != 0))
                          && (q == 0 || !head_passed_q);
      end
      group_first[g] = queue_group[g] & ~(queue_group[g] - 1'b1);
      group_pos[g]   = '0;
      for (int unsigned q = 0; q < QueueDepth; q++) begin
        if (group_first[g][q]) begin
          group_pos[g] = QueuePosWidth'(q);
        end
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_cand
    assign cand_valid_o[g] = |queue_group[g];
    assign cand_o[g]       = queue_q[group_pos[g]].cand;
    assign cand_id_o[g]    = queue_q[group_pos[g]].id;
  end

  assign head_err_o = queue_valid[0] && queue_q[0].cand.err;
  assign head_o     = queue_q[0].cand;
  assign head_id_o  = queue_q[0].id;

  // A direct line is never an error read and always has the two beats of a line
  always_comb begin
    if (direct) begin
      new_entry.cand.entry = direct_idx;
      new_entry.cand.group = direct_group;
      new_entry.cand.err   = 1'b0;
      new_entry.cand.slot  = ready_slot_i[direct_group];
      new_entry.cand.resp  = ready_slverr_i[direct_group] ? AXI_SLVERR : AXI_OKAY;
      new_entry.cand.len   = LenWidth'(BeatsPerLine - 1);
      new_entry.id         = id_q[direct_idx];
    end else begin
      new_entry.cand.entry = ret_idx;
      new_entry.cand.group = group_q[ret_idx];
      new_entry.cand.err   = err_q[ret_idx];
      new_entry.cand.slot  = slot_q[ret_idx];
      new_entry.cand.resp  = resp_q[ret_idx];
      new_entry.cand.len   = len_q[ret_idx];
      new_entry.id         = id_q[ret_idx];
    end
  end

  // At most one entry leaves per cycle, and the ones above it move down
  always_comb begin
    remove = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (move_i[g]) begin
        remove = group_first[g];
      end
    end
    if (move_err_i) begin
      remove = QueueDepth'(1'b1);
    end
  end

  logic                       removed;
  logic [QueueCountWidth-1:0] push_pos;

  assign removed  = |remove;
  assign push_pos = queue_count_q - QueueCountWidth'(removed);

  always_comb begin
    queue_d = queue_q;
    for (int unsigned q = 0; q + 1 < QueueDepth; q++) begin
      logic shift;
      shift = 1'b0;
      for (int unsigned o = 0; o <= q; o++) begin
        shift |= remove[o];
      end
      if (shift) begin
        queue_d[q] = queue_q[q+1];
      end
    end
    if (push) begin
      queue_d[push_pos[QueuePosWidth-1:0]] = new_entry;
    end
    queue_count_d = queue_count_q + QueueCountWidth'(push) - QueueCountWidth'(removed);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
      head_passed_q <= 1'b0;
    end else begin
      queue_q       <= queue_d;
      queue_count_q <= queue_count_d;
      if (remove[0] || !queue_valid[0]) begin
        head_passed_q <= 1'b0;
      end else if (removed) begin
        head_passed_q <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Observation points per group, one cycle late: reads waiting here for a return slot, and
  // slots held by lines that are back in the return buffer, either behind an older read with
  // their ID or waiting for the R channel (return pick and return queue)
  /* verilator lint_off UNUSEDSIGNAL */
  int obs_slot_wait[NumGroups];
  int obs_id_wait[NumGroups];
  int obs_r_wait[NumGroups];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk_i) begin
    int slot_wait[NumGroups];
    int id_wait[NumGroups];
    int r_wait[NumGroups];
    for (int unsigned g = 0; g < NumGroups; g++) begin
      slot_wait[g] = 0;
      id_wait[g]   = 0;
      r_wait[g]    = 0;
    end
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_q[i] && !err_q[i]) begin
        slot_wait[group_q[i]] += int'(!granted_q[i]);
        id_wait[group_q[i]] += int'(ready_q[i] && rwait_q[i]);
        r_wait[group_q[i]] += int'(ready_q[i] && !rwait_q[i] && !rsel_q[i]);
      end
    end
    for (int unsigned q = 0; q < QueueDepth; q++) begin
      if (queue_valid[q] && !queue_q[q].cand.err) begin
        r_wait[queue_q[q].cand.group] += 1;
      end
    end
    obs_slot_wait <= slot_wait;
    obs_id_wait   <= id_wait;
    obs_r_wait    <= r_wait;
  end
`endif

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
  `SF_ASSERT_NEVER(MoveWithoutCandidate, |(move_i & ~cand_valid_o), clk_i, rst_ni)
  `SF_ASSERT_NEVER(HeadPassedTwice, head_passed_q && removed && !remove[0], clk_i, rst_ni)
  `SF_COVER(HeadPassed, head_passed_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(MoveErrWithoutHead, move_err_i && !head_err_o, clk_i, rst_ni)
  `SF_ASSERT(OneMovePerCycle, $onehot0({move_i, move_err_i}), clk_i, rst_ni)
  `SF_ASSERT_NEVER(PushOnFull, push && !queue_room, clk_i, rst_ni)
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
