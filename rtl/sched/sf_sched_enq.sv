// Enqueue stage of one group. Accepted host reads, host writes and maintenance reads wait here
// one cycle while the write queue finds the youngest queued write to their line, which becomes
// their blocker, and then enter their queue side together with any write-back of that cycle.
// A host read to an idle bank offers its ACT to stage 2 from here when the bank is closed, or
// itself as a fresh row hit when it hits the open row.
`include "sf_assert.svh"

module sf_sched_enq
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned ReadDepth    = ReadQueueDepth,
    parameter  int unsigned WriteDepth   = WriteQueueDepth,
    localparam int unsigned FreeIdxWidth = $clog2(ReadDepth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic running_i,

    // Host requests; the port of a request is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         rd_req_valid_i,
    input  host_rd_req_t rd_req_i,
    output logic         rd_req_ready_o,
    input  logic         wr_req_valid_i,
    input  host_wr_req_t wr_req_i,
    output logic         wr_req_ready_o,
    output logic         accept_o,

    // Maintenance reads accepted by the maintenance unit
    input logic                           mnt_accept_i,
    input logic     [    MdbIdxWidth-1:0] mnt_accept_slot_i,
    input logic     [MaintRdIdxWidth-1:0] mnt_accept_entry_i,
    input mnt_req_t                       mnt_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write-back entering the write side in this cycle
    input logic                             wb_valid_i,
    input logic                             wb_alloc_i,
    input logic       [    MdbIdxWidth-1:0] wb_slot_i,
    input logic       [MaintWrIdxWidth-1:0] wb_entry_i,
    input dram_addr_t                       wb_addr_i,
    input logic                             wb_poison_i,
    input logic                             wb_walk_i,

    // Youngest queued write to each line of the stage
    output dram_addr_t [2:0]                 lookup_addr_o,
    input  logic       [2:0]                 lookup_found_i,
    input  logic       [2:0][WrIdxWidth-1:0] lookup_idx_i,
    input  logic       [2:0]                 lookup_issued_i,

    // Queue and bank state
    input logic [   ReadDepth-1:0]               rd_host_valid_i,
    input logic [NumFlatBanks-1:0]               bank_open_i,
    input logic [NumFlatBanks-1:0]               bank_open_d_i,
    input logic [NumFlatBanks-1:0][RowWidth-1:0] bank_row_d_i,
    input logic [NumFlatBanks-1:0]               act_ok_i,
    input logic [NumFlatBanks-1:0]               col_ok_rd_i,
    input logic                                  rd_bank_idle_i,
    input logic                                  read_open_i,

    // Allocation into the read side (port 0 host read, port 1 maintenance read) and the write
    // side (port 0 host write, port 1 write-back)
    output alloc_t [           1:0] rd_alloc_o,
    output alloc_t [           1:0] wr_alloc_o,
    output logic                    young_clear_valid_o,
    output logic   [WrIdxWidth-1:0] young_clear_idx_o,

    // Host write of the stage, for the dirty check of the maintenance steps
    output logic                         host_wr_valid_o,
    output dram_addr_t                   host_wr_addr_o,
    output logic       [WdbIdxWidth-1:0] host_wr_idx_o,

    // ACT of the host read in the stage
    output logic                          fresh_act_o,
    output dram_addr_t                    fresh_addr_o,
    output logic       [SideIdxWidth-1:0] fresh_idx_o,

    // Fresh row hit, offered to the column slot one cycle before its entry reaches level 2
    output logic                    fresh_hit_o,
    output logic [SideIdxWidth-1:0] fresh_hit_idx_o,

    // Ranks with a request in the stage, or in the stage one cycle ago
    output logic [MaxRanks-1:0] rank_busy_o,
    output logic                busy_o
);

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                     valid;
    logic [EntryIdxWidth-1:0] idx;
    dram_addr_t               addr;
    logic [SlotWidth-1:0]     slot;
  } host_rd_stage_t;

  typedef struct packed {
    logic                   valid;
    logic [WdbIdxWidth-1:0] idx;
    dram_addr_t             addr;
  } host_wr_stage_t;

  typedef struct packed {
    logic                       valid;
    logic [MdbIdxWidth-1:0]     slot;
    logic [MaintRdIdxWidth-1:0] entry;
    dram_addr_t                 addr;
    logic                       walk;
  } maint_rd_stage_t;

  host_rd_stage_t                      enq_rd_q;
  host_wr_stage_t                      enq_wr_q;
  maint_rd_stage_t                     enq_mnt_q;

  logic            [    ReadDepth-1:0] rd_free;
  logic            [    ReadDepth-1:0] rd_reserved;
  logic                                rd_free_valid;
  logic            [    ReadDepth-1:0] rd_free_onehot;
  logic            [EntryIdxWidth-1:0] rd_free_idx;

  always_comb begin
    rd_reserved = '0;
    rd_reserved[enq_rd_q.idx[FreeIdxWidth-1:0]] = enq_rd_q.valid;
  end
  assign rd_free = ~rd_host_valid_i & ~rd_reserved;

  sf_ffs #(
      .N(ReadDepth)
  ) u_rd_free (
      .req_i       (rd_free),
      .start_mask_i('0),
      .valid_o     (rd_free_valid),
      .onehot_o    (rd_free_onehot),
      .idx_o       (rd_free_idx[FreeIdxWidth-1:0])
  );

  if (FreeIdxWidth < EntryIdxWidth) begin : g_free_pad
    assign rd_free_idx[EntryIdxWidth-1:FreeIdxWidth] = '0;
  end

  logic rd_accept;
  logic wr_accept;

  assign rd_req_ready_o = running_i && rd_free_valid;
  assign wr_req_ready_o = running_i;
  assign rd_accept      = rd_req_valid_i && rd_req_ready_o;
  assign wr_accept      = wr_req_valid_i && wr_req_ready_o;
  assign accept_o       = rd_accept || wr_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_rd_q  <= '0;
      enq_wr_q  <= '0;
      enq_mnt_q <= '0;
    end else begin
      enq_rd_q.valid  <= rd_accept;
      enq_rd_q.idx    <= rd_free_idx;
      enq_rd_q.addr   <= rd_req_i.addr;
      enq_rd_q.slot   <= SlotWidth'(rd_req_i.slot);
      enq_wr_q.valid  <= wr_accept;
      enq_wr_q.idx    <= wr_req_i.slot;
      enq_wr_q.addr   <= wr_req_i.addr;
      enq_mnt_q.valid <= mnt_accept_i;
      enq_mnt_q.slot  <= mnt_accept_slot_i;
      enq_mnt_q.entry <= mnt_accept_entry_i;
      enq_mnt_q.addr  <= mnt_req_i.addr;
      enq_mnt_q.walk  <= mnt_req_i.kind == MNT_REBUILD;
    end
  end

  assign busy_o = enq_rd_q.valid || enq_wr_q.valid || enq_mnt_q.valid;

  assign host_wr_valid_o = enq_wr_q.valid;
  assign host_wr_addr_o = enq_wr_q.addr;
  assign host_wr_idx_o = enq_wr_q.idx;

  // ---------------------------------------------------------------------------
  // Blockers
  // ---------------------------------------------------------------------------

  assign lookup_addr_o[0] = enq_rd_q.addr;
  assign lookup_addr_o[1] = enq_mnt_q.addr;
  assign lookup_addr_o[2] = enq_wr_q.addr;

  // Writes of this stage are older than its reads: host write, then the write-back
  typedef struct packed {
    logic                  valid;
    logic [WrIdxWidth-1:0] idx;
    logic                  issued;
  } blocker_t;

  function automatic blocker_t read_blocker(input dram_addr_t addr, input logic found,
                                            input logic [WrIdxWidth-1:0] idx, input logic issued);
    blocker_t blk;
    if (wb_alloc_i && wb_addr_i == addr) begin
      blk.valid  = 1'b1;
      blk.idx    = WrIdxWidth'(WriteDepth) + WrIdxWidth'(wb_entry_i);
      blk.issued = 1'b0;
    end else if (enq_wr_q.valid && enq_wr_q.addr == addr) begin
      blk.valid  = 1'b1;
      blk.idx    = WrIdxWidth'(enq_wr_q.idx);
      blk.issued = 1'b0;
    end else begin
      blk.valid  = found;
      blk.idx    = idx;
      blk.issued = issued;
    end
    return blk;
  endfunction

  blocker_t rd_blk;
  blocker_t mnt_blk;
  blocker_t wr_blk;

  assign rd_blk = read_blocker(
      enq_rd_q.addr, lookup_found_i[0], lookup_idx_i[0], lookup_issued_i[0]
  );
  assign mnt_blk = read_blocker(
      enq_mnt_q.addr, lookup_found_i[1], lookup_idx_i[1], lookup_issued_i[1]
  );
  assign wr_blk.valid = lookup_found_i[2];
  assign wr_blk.idx = lookup_idx_i[2];
  assign wr_blk.issued = lookup_issued_i[2];

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  function automatic logic alloc_hit(input dram_addr_t addr);
    return bank_open_d_i[flat_bank(addr)] && bank_row_d_i[flat_bank(addr)] == addr.row;
  endfunction

  assign rd_alloc_o[0].valid      = enq_rd_q.valid;
  assign rd_alloc_o[0].idx        = SideIdxWidth'(enq_rd_q.idx);
  assign rd_alloc_o[0].addr       = enq_rd_q.addr;
  assign rd_alloc_o[0].slot       = enq_rd_q.slot;
  assign rd_alloc_o[0].blk_valid  = rd_blk.valid;
  assign rd_alloc_o[0].blk_idx    = rd_blk.idx;
  assign rd_alloc_o[0].blk_issued = rd_blk.issued;
  assign rd_alloc_o[0].hit        = alloc_hit(enq_rd_q.addr);
  assign rd_alloc_o[0].walk       = 1'b0;

  assign rd_alloc_o[1].valid      = enq_mnt_q.valid;
  assign rd_alloc_o[1].idx        = SideIdxWidth'(ReadDepth) + SideIdxWidth'(enq_mnt_q.entry);
  assign rd_alloc_o[1].addr       = enq_mnt_q.addr;
  assign rd_alloc_o[1].slot       = SlotWidth'(enq_mnt_q.slot);
  assign rd_alloc_o[1].blk_valid  = mnt_blk.valid;
  assign rd_alloc_o[1].blk_idx    = mnt_blk.idx;
  assign rd_alloc_o[1].blk_issued = mnt_blk.issued;
  assign rd_alloc_o[1].hit        = alloc_hit(enq_mnt_q.addr);
  assign rd_alloc_o[1].walk       = enq_mnt_q.walk;

  assign wr_alloc_o[0].valid      = enq_wr_q.valid;
  assign wr_alloc_o[0].idx        = SideIdxWidth'(enq_wr_q.idx);
  assign wr_alloc_o[0].addr       = enq_wr_q.addr;
  assign wr_alloc_o[0].slot       = SlotWidth'(enq_wr_q.idx);
  assign wr_alloc_o[0].blk_valid  = wr_blk.valid;
  assign wr_alloc_o[0].blk_idx    = wr_blk.idx;
  assign wr_alloc_o[0].blk_issued = wr_blk.issued;
  assign wr_alloc_o[0].hit        = alloc_hit(enq_wr_q.addr);
  assign wr_alloc_o[0].walk       = 1'b0;

  // A poisoned write-back carries its flag in the top slot bit
  assign wr_alloc_o[1].valid      = wb_alloc_i;
  assign wr_alloc_o[1].idx        = SideIdxWidth'(WriteDepth) + SideIdxWidth'(wb_entry_i);
  assign wr_alloc_o[1].addr       = wb_addr_i;
  assign wr_alloc_o[1].slot       = {wb_poison_i, wb_slot_i};
  assign wr_alloc_o[1].blk_valid  = 1'b0;
  assign wr_alloc_o[1].blk_idx    = '0;
  assign wr_alloc_o[1].blk_issued = 1'b0;
  assign wr_alloc_o[1].hit        = alloc_hit(wb_addr_i);
  assign wr_alloc_o[1].walk       = wb_walk_i;

  assign young_clear_valid_o      = enq_wr_q.valid && wr_blk.valid;
  assign young_clear_idx_o        = wr_blk.idx;

  // ---------------------------------------------------------------------------
  // ACT from the enqueue stage
  // ---------------------------------------------------------------------------

  // A host read to an idle, closed bank may be activated from the enqueue stage, three cycles
  // before its entry reaches level 2. Its bank readiness for the next cycle is taken at
  // acceptance, so the pick holds it back only against the picks of the last two cycles.
  logic enq_rd_act_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_rd_act_ok_q <= 1'b0;
    end else begin
      enq_rd_act_ok_q <= act_ok_i[flat_bank(rd_req_i.addr)];
    end
  end

  assign fresh_act_o  = enq_rd_q.valid && enq_rd_act_ok_q && rd_bank_idle_i
                     && !bank_open_i[flat_bank(
      enq_rd_q.addr
  )] && read_open_i;
  assign fresh_addr_o = enq_rd_q.addr;
  assign fresh_idx_o = SideIdxWidth'(enq_rd_q.idx);

  // ---------------------------------------------------------------------------
  // Fresh row hit
  // ---------------------------------------------------------------------------

  // A host read that hits the open row of a bank holding no other read entry, with no blocker,
  // goes to level 2 in the cycle after next. The bank check looks at the entries' valid bits,
  // which already hold the read of the last enqueue stage, so a miss one cycle ahead of it in
  // the same bank keeps it out. The open rows are the same that stage 1 sees in the next cycle.
  // Its column readiness is taken in the next cycle, when its entry exists.
  typedef struct packed {
    logic                     valid;
    logic [EntryIdxWidth-1:0] idx;
    logic [FlatBankWidth-1:0] bank;
  } fresh_hit_t;

  fresh_hit_t                     fresh_hit_q;
  logic                           fresh_ready_q;
  logic       [EntryIdxWidth-1:0] fresh_ready_idx_q;
  logic                           fresh_hit;

  assign fresh_hit = enq_rd_q.valid && alloc_hit(
      enq_rd_q.addr
  ) && !rd_blk.valid && rd_bank_idle_i && !(enq_mnt_q.valid && flat_bank(
      enq_mnt_q.addr
  ) == flat_bank(
      enq_rd_q.addr
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_hit_q       <= '0;
      fresh_ready_q     <= 1'b0;
      fresh_ready_idx_q <= '0;
    end else begin
      fresh_hit_q.valid <= fresh_hit;
      fresh_hit_q.idx   <= enq_rd_q.idx;
      fresh_hit_q.bank  <= flat_bank(enq_rd_q.addr);
      fresh_ready_q     <= fresh_hit_q.valid && col_ok_rd_i[fresh_hit_q.bank];
      fresh_ready_idx_q <= fresh_hit_q.idx;
    end
  end

  assign fresh_hit_o     = fresh_ready_q;
  assign fresh_hit_idx_o = SideIdxWidth'(fresh_ready_idx_q);

  // ---------------------------------------------------------------------------
  // Ranks with requests on their way into the queue
  // ---------------------------------------------------------------------------

  // The queue summaries are registered and see a new entry only two cycles after its enqueue
  // stage, so the ranks of the last enqueue stage stay busy for the cycle between.
  logic [MaxRanks-1:0] enq_ranks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_ranks_q <= '0;
    end else begin
      enq_ranks_q <= '0;
      if (enq_rd_q.valid) begin
        enq_ranks_q[enq_rd_q.addr.rank] <= 1'b1;
      end
      if (enq_wr_q.valid) begin
        enq_ranks_q[enq_wr_q.addr.rank] <= 1'b1;
      end
      if (enq_mnt_q.valid) begin
        enq_ranks_q[enq_mnt_q.addr.rank] <= 1'b1;
      end
      if (wb_alloc_i) begin
        enq_ranks_q[wb_addr_i.rank] <= 1'b1;
      end
    end
  end

  logic [MaxRanks-1:0] rank_busy;

  always_comb begin
    rank_busy = enq_ranks_q;
    if (enq_rd_q.valid) begin
      rank_busy[enq_rd_q.addr.rank] = 1'b1;
    end
    if (enq_wr_q.valid) begin
      rank_busy[enq_wr_q.addr.rank] = 1'b1;
    end
    if (enq_mnt_q.valid) begin
      rank_busy[enq_mnt_q.addr.rank] = 1'b1;
    end
    if (wb_valid_i) begin
      rank_busy[wb_addr_i.rank] = 1'b1;
    end
  end

  assign rank_busy_o = rank_busy;

  `SF_ASSERT_NEVER(WriteBackFindsWrite,
                   wb_alloc_i && lookup_found_i[2] && enq_wr_q.addr == wb_addr_i && !enq_wr_q.valid,
                   clk_i, rst_ni)

  logic unused;
  assign unused = ^{rd_free_onehot};

endmodule
