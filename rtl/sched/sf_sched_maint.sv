// Maintenance steps of one group: step table with the conflict check, the maintenance data
// buffer and step completion. A step holds table entry k and data slot k from acceptance until
// its result is reported, and a maintenance read entry while its read is queued. When the data
// returns, the write-back waits in the table in arrival order until a write batch drains it,
// and only then takes a maintenance write entry. A host write enqueued after the step's read,
// up to and including the cycle of that drain, marks the step dirty and the write-back is
// dropped in favour of the host.
`include "sf_assert.svh"

module sf_sched_maint
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned Depth          = MaintDepth,
    parameter  int unsigned RdDepth        = MaintRdDepth,
    parameter  int unsigned WrDepth        = MaintWrDepth,
    localparam int unsigned StepIdxWidth   = $clog2(Depth),
    localparam int unsigned RdEntryWidth   = $clog2(RdDepth),
    localparam int unsigned WrEntryWidth   = $clog2(WrDepth),
    localparam int unsigned WaitCountWidth = $clog2(Depth + 1)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        accept_ok_i,
    input logic [11:0] age_cap_i,

    // Step requests
    input  logic                        mnt_req_valid_i,
    input  mnt_req_t                    mnt_req_i,
    output logic                        mnt_req_ready_o,
    output logic                        accept_valid_o,
    output logic     [StepIdxWidth-1:0] accept_slot_o,
    output logic     [RdEntryWidth-1:0] accept_entry_o,

    // Maintenance entries of the queue sides in use
    input logic [RdDepth-1:0] rd_entry_valid_i,
    input logic [WrDepth-1:0] wr_entry_valid_i,

    // Enqueue stage: maintenance read allocated, host write enqueued
    input logic                          read_alloc_valid_i,
    input logic       [StepIdxWidth-1:0] read_alloc_slot_i,
    input logic                          host_wr_valid_i,
    input dram_addr_t                    host_wr_addr_i,
    input logic       [ WdbIdxWidth-1:0] host_wr_idx_i,

    // Waiting write-backs, and the one the batch drains in this cycle
    input  logic                            drain_i,
    output logic       [WaitCountWidth-1:0] wait_count_o,
    output logic                            wait_aged_o,
    output logic                            wait_any_o,
    output logic                            wait_ready_o,
    output logic                            wb_valid_o,
    output logic                            wb_drop_o,
    output logic       [  StepIdxWidth-1:0] wb_slot_o,
    output logic       [  WrEntryWidth-1:0] wb_entry_o,
    output dram_addr_t                      wb_addr_o,
    output logic                            wb_poison_o,
    output logic                            wb_walk_o,

    // Retirements
    input logic                     wr_retire_valid_i,
    input logic                     wr_retire_maint_i,
    input logic [EntryIdxWidth-1:0] wr_retire_idx_i,

    // Data buffer
    input  logic                    mdb_wr_valid_i,
    input  logic [StepIdxWidth-1:0] mdb_wr_slot_i,
    input  logic [   LineWidth-1:0] mdb_wr_data_i,
    input  logic                    mdb_wr_ue_i,
    input  logic                    mdb_wr_mismatch_i,
    input  logic                    mdb_rd_en_i,
    input  logic [StepIdxWidth-1:0] mdb_rd_slot_i,
    output logic [   LineWidth-1:0] mdb_rd_data_o,

    // Results
    output logic                  mnt_done_valid_o,
    output mnt_done_t             mnt_done_o,
    output mnt_kind_e [Depth-1:0] kind_o,
    output logic                  busy_o
);

  // Step table
  logic        [       Depth-1:0]                   busy_q;
  dram_addr_t  [       Depth-1:0]                   addr_q;
  mnt_kind_e   [       Depth-1:0]                   kind_q;
  logic        [       Depth-1:0]                   conflict_q;
  logic        [       Depth-1:0]                   waiting_q;
  logic        [       Depth-1:0]                   dirty_q;
  logic        [       Depth-1:0][ WdbIdxWidth-1:0] dirty_idx_q;
  logic        [       Depth-1:0]                   dirty_retired_q;
  logic        [       Depth-1:0]                   dropped_q;
  logic        [       Depth-1:0]                   poison_q;
  logic        [       Depth-1:0]                   mismatch_q;
  logic        [       Depth-1:0]                   done_q;
  mnt_result_e [       Depth-1:0]                   result_q;

  // Step of each maintenance write entry
  logic        [     WrDepth-1:0][StepIdxWidth-1:0] wr_step_q;

  // Data arrival stage
  logic                                             arrive_q;
  logic        [StepIdxWidth-1:0]                   arrive_slot_q;
  logic                                             arrive_ue_q;
  logic                                             arrive_mismatch_q;

  // Acceptance needs a free table entry and a free read entry
  logic        [       Depth-1:0]                   free;
  logic                                             free_valid;
  logic        [       Depth-1:0]                   free_onehot;
  logic        [StepIdxWidth-1:0]                   free_slot;
  logic        [     RdDepth-1:0]                   rd_free;
  logic                                             rd_free_valid;
  logic        [     RdDepth-1:0]                   rd_free_onehot;
  logic        [RdEntryWidth-1:0]                   rd_free_idx;
  logic                                             accept_q;
  logic        [RdEntryWidth-1:0]                   accept_entry_q;

  assign free = ~busy_q;

  sf_ffs #(
      .N(Depth)
  ) u_free (
      .req_i       (free),
      .start_mask_i('0),
      .valid_o     (free_valid),
      .onehot_o    (free_onehot),
      .idx_o       (free_slot)
  );

  // The entry accepted last cycle is in the enqueue stage and not yet valid in the queue
  always_comb begin
    rd_free = ~rd_entry_valid_i;
    if (accept_q) begin
      rd_free[accept_entry_q] = 1'b0;
    end
  end

  sf_ffs #(
      .N(RdDepth)
  ) u_rd_free (
      .req_i       (rd_free),
      .start_mask_i('0),
      .valid_o     (rd_free_valid),
      .onehot_o    (rd_free_onehot),
      .idx_o       (rd_free_idx)
  );

  assign mnt_req_ready_o = free_valid && rd_free_valid && accept_ok_i;
  assign accept_valid_o  = mnt_req_valid_i && mnt_req_ready_o;
  assign accept_slot_o   = free_slot;
  assign accept_entry_o  = rd_free_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q       <= 1'b0;
      accept_entry_q <= '0;
    end else begin
      accept_q       <= accept_valid_o;
      accept_entry_q <= rd_free_idx;
    end
  end

  // Host writes that land on a step between its read and the drain of its write-back
  logic [Depth-1:0] host_hit;
  for (genvar k = 0; k < Depth; k++) begin : g_conflict
    assign host_hit[k] = host_wr_valid_i && busy_q[k] && (conflict_q[k] || waiting_q[k])
                      && addr_q[k] == host_wr_addr_i;
  end

  // A scrub leaves a UE line as it is, and only a rebuild step writes it back as poison
  logic arrive_skip;
  assign arrive_skip = arrive_ue_q && kind_q[arrive_slot_q] != MNT_REBUILD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q          <= 1'b0;
      arrive_slot_q     <= '0;
      arrive_ue_q       <= 1'b0;
      arrive_mismatch_q <= 1'b0;
    end else begin
      arrive_q          <= mdb_wr_valid_i;
      arrive_slot_q     <= mdb_wr_slot_i;
      arrive_ue_q       <= mdb_wr_ue_i;
      arrive_mismatch_q <= mdb_wr_mismatch_i;
    end
  end

  // Waiting write-backs in arrival order, each with its arrival cycle
  localparam int unsigned StampWidth = 16;

  typedef struct packed {
    logic [StepIdxWidth-1:0] slot;
    logic [StampWidth-1:0]   stamp;
  } wait_t;

  logic  [StampWidth-1:0] now_q;
  logic                   wait_push;
  logic                   wait_pop;
  wait_t                  wait_in;
  wait_t                  wait_head;
  logic                   wait_empty;
  logic                   wait_full;
  logic  [StampWidth-1:0] head_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign wait_push     = arrive_q && !arrive_skip;
  assign wait_in.slot  = arrive_slot_q;
  assign wait_in.stamp = now_q;

  sf_fifo #(
      .Width($bits(wait_t)),
      .Depth(Depth)
  ) u_wait (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (wait_push),
      .data_i (wait_in),
      .pop_i  (wait_pop),
      .data_o (wait_head),
      .empty_o(wait_empty),
      .full_o (wait_full),
      .count_o(wait_count_o)
  );

  // The stamp difference wraps after 2**16 cycles, so we also count the half-periods of the stamp
  // that the waiting write-backs have seen. They leave in arrival order, so those that have seen
  // one or two half-periods are always the oldest ones, and two counts of them replace a count
  // per step. Two half-periods make the head over any age cap, so a long quiesce or self-refresh
  // can't make it look young again.
  logic                      half_tick;
  logic [WaitCountWidth-1:0] seen_one_q;
  logic [WaitCountWidth-1:0] seen_two_q;
  logic [WaitCountWidth-1:0] seen_one_left;
  logic [WaitCountWidth-1:0] seen_two_left;

  assign half_tick = now_q[StampWidth-2:0] == '0;
  assign head_age = now_q - wait_head.stamp;
  assign wait_aged_o = !wait_empty && (head_age >= StampWidth'(age_cap_i) || seen_two_q != '0);
  assign wait_any_o = !wait_empty;

  // The head leaves from the front of both counts
  assign seen_one_left = seen_one_q - WaitCountWidth'(wait_pop && seen_one_q != '0);
  assign seen_two_left = seen_two_q - WaitCountWidth'(wait_pop && seen_two_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_one_q <= '0;
      seen_two_q <= '0;
    end else if (half_tick) begin
      seen_one_q <= wait_count_o - WaitCountWidth'(wait_pop);
      seen_two_q <= seen_one_left;
    end else begin
      seen_one_q <= seen_one_left;
      seen_two_q <= seen_two_left;
    end
  end

  // Drain: the oldest write-back takes a free write entry, or is dropped when dirty
  logic                    wr_free_valid;
  logic [     WrDepth-1:0] wr_free_onehot;
  logic [WrEntryWidth-1:0] wr_free_idx;
  logic [StepIdxWidth-1:0] head;

  sf_ffs #(
      .N(WrDepth)
  ) u_wr_free (
      .req_i       (~wr_entry_valid_i),
      .start_mask_i('0),
      .valid_o     (wr_free_valid),
      .onehot_o    (wr_free_onehot),
      .idx_o       (wr_free_idx)
  );

  assign head         = wait_head.slot;
  assign wait_ready_o = !wait_empty && wr_free_valid;
  assign wait_pop     = drain_i && wait_ready_o;
  assign wb_valid_o   = wait_pop;
  assign wb_slot_o    = head;
  assign wb_entry_o   = wr_free_idx;
  assign wb_addr_o    = addr_q[head];
  assign wb_poison_o  = poison_q[head];
  assign wb_walk_o    = kind_q[head] == MNT_REBUILD;
  assign wb_drop_o    = dirty_q[head] || host_hit[head];

  // Completion, one result per cycle
  logic                    done_valid;
  logic [       Depth-1:0] done_onehot;
  logic [StepIdxWidth-1:0] done_slot;

  sf_ffs #(
      .N(Depth)
  ) u_done (
      .req_i       (done_q),
      .start_mask_i('0),
      .valid_o     (done_valid),
      .onehot_o    (done_onehot),
      .idx_o       (done_slot)
  );

  logic                    wr_retire_step;
  logic [StepIdxWidth-1:0] wr_retire_slot;

  assign wr_retire_step = wr_retire_valid_i && wr_retire_maint_i;
  assign wr_retire_slot = wr_step_q[WrEntryWidth'(wr_retire_idx_i)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_step_q <= '0;
    end else if (wb_valid_o && !wb_drop_o) begin
      wr_step_q[wr_free_idx] <= head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      addr_q <= '0;
      for (int unsigned k = 0; k < Depth; k++) begin
        kind_q[k]   <= MNT_SCRUB_PATROL;
        result_q[k] <= MNT_WRITTEN;
      end
      conflict_q      <= '0;
      waiting_q       <= '0;
      dirty_q         <= '0;
      dirty_idx_q     <= '0;
      dirty_retired_q <= '0;
      dropped_q       <= '0;
      poison_q        <= '0;
      mismatch_q      <= '0;
      done_q          <= '0;
    end else begin
      for (int unsigned k = 0; k < Depth; k++) begin
        if (accept_valid_o && free_onehot[k]) begin
          busy_q[k]          <= 1'b1;
          addr_q[k]          <= mnt_req_i.addr;
          kind_q[k]          <= mnt_req_i.kind;
          conflict_q[k]      <= 1'b0;
          waiting_q[k]       <= 1'b0;
          dirty_q[k]         <= 1'b0;
          dirty_retired_q[k] <= 1'b0;
          dropped_q[k]       <= 1'b0;
          poison_q[k]        <= 1'b0;
          mismatch_q[k]      <= 1'b0;
          done_q[k]          <= 1'b0;
        end else begin
          if (read_alloc_valid_i && read_alloc_slot_i == StepIdxWidth'(k)) begin
            conflict_q[k] <= 1'b1;
          end

          if (host_hit[k]) begin
            dirty_q[k]         <= 1'b1;
            dirty_idx_q[k]     <= host_wr_idx_i;
            dirty_retired_q[k] <= 1'b0;
          end else if (wr_retire_valid_i && !wr_retire_maint_i && dirty_q[k]
                       && wr_retire_idx_i == EntryIdxWidth'(dirty_idx_q[k])) begin
            dirty_retired_q[k] <= 1'b1;
          end

          // Data arrived: the write-back waits for its batch, or a scrubbed UE line is done
          if (arrive_q && arrive_slot_q == StepIdxWidth'(k)) begin
            conflict_q[k] <= 1'b0;
            waiting_q[k]  <= !arrive_skip;
            poison_q[k]   <= arrive_ue_q;
            mismatch_q[k] <= arrive_mismatch_q;
            if (arrive_skip) begin
              done_q[k]   <= 1'b1;
              result_q[k] <= MNT_UE;
            end
          end

          // Drained: from here on an ordinary write, or dropped for the host write
          if (wb_valid_o && head == StepIdxWidth'(k)) begin
            waiting_q[k] <= 1'b0;
            dropped_q[k] <= wb_drop_o;
          end

          if (wr_retire_step && wr_retire_slot == StepIdxWidth'(k)) begin
            done_q[k]   <= 1'b1;
            result_q[k] <= poison_q[k] ? MNT_UE : MNT_WRITTEN;
          end

          // The host write that won must have retired before the step reports
          if (dropped_q[k] && dirty_retired_q[k] && !done_q[k]) begin
            done_q[k]    <= 1'b1;
            result_q[k]  <= MNT_DIRTY;
            dropped_q[k] <= 1'b0;
          end

          if (done_valid && done_onehot[k]) begin
            busy_q[k] <= 1'b0;
            done_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_done_valid_o <= 1'b0;
      mnt_done_o       <= '0;
    end else begin
      mnt_done_valid_o    <= done_valid;
      mnt_done_o.addr     <= addr_q[done_slot];
      mnt_done_o.kind     <= kind_q[done_slot];
      mnt_done_o.result   <= result_q[done_slot];
      mnt_done_o.mismatch <= mismatch_q[done_slot];
    end
  end

  assign busy_o = |busy_q;
  assign kind_o = kind_q;

  // Data buffer
  sf_ram_1r1w #(
      .Width(LineWidth),
      .Depth(Depth)
  ) u_mdb (
      .clk_i  (clk_i),
      .we_i   (mdb_wr_valid_i),
      .waddr_i(mdb_wr_slot_i),
      .wdata_i(mdb_wr_data_i),
      .re_i   (mdb_rd_en_i),
      .raddr_i(mdb_rd_slot_i),
      .rdata_o(mdb_rd_data_o)
  );

  logic unused;
  assign unused = ^{rd_free_onehot, wr_free_onehot};

`ifndef SYNTHESIS
  // Host writes to a step's line after its read, tracked apart from the dirty flags
  logic [Depth-1:0] read_queued_q;
  logic [Depth-1:0] newer_write_q;
  logic [Depth-1:0] newer_write;

  for (genvar k = 0; k < Depth; k++) begin : g_newer
    assign newer_write[k] = newer_write_q[k] || (read_queued_q[k] && host_wr_valid_i
                                                 && host_wr_addr_i == addr_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_queued_q <= '0;
      newer_write_q <= '0;
    end else begin
      for (int unsigned k = 0; k < Depth; k++) begin
        if (accept_valid_o && free_onehot[k]) begin
          read_queued_q[k] <= 1'b0;
          newer_write_q[k] <= 1'b0;
        end else begin
          read_queued_q[k] <= read_queued_q[k]
                              || (read_alloc_valid_i && read_alloc_slot_i == StepIdxWidth'(k));
          newer_write_q[k] <= newer_write[k];
        end
      end
    end
  end

  `SF_ASSERT_NEVER(WritebackOverHostWrite, wb_valid_o && !wb_drop_o && newer_write[head], clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(CleanWritebackDropped, wb_valid_o && wb_drop_o && !newer_write[head], clk_i,
                   rst_ni)
`endif

  `SF_ASSERT_NEVER(DataForIdleStep, mdb_wr_valid_i && !busy_q[mdb_wr_slot_i], clk_i, rst_ni)
  `SF_ASSERT_NEVER(DataTwice, arrive_q && !conflict_q[arrive_slot_q], clk_i, rst_ni)
  `SF_ASSERT_NEVER(DrainIdleStep, wb_valid_o && !waiting_q[head], clk_i, rst_ni)
  `SF_ASSERT_NEVER(WaitOverflow, wait_push && wait_full, clk_i, rst_ni)
  `SF_ASSERT_NEVER(RetireIdleStep, wr_retire_step && !busy_q[wr_retire_slot], clk_i, rst_ni)
  `SF_ASSERT(WaitCountExact, int'(wait_count_o) == $countones(waiting_q), clk_i, rst_ni)
  `SF_ASSERT(SeenWithinWaiting, seen_two_q <= seen_one_q && seen_one_q <= wait_count_o, clk_i,
             rst_ni)
  `SF_COVER(DirtyDrop, wb_valid_o && wb_drop_o, clk_i, rst_ni)
  `SF_COVER(DirtyInDrainCycle, wb_valid_o && host_hit[head] && !dirty_q[head], clk_i, rst_ni)
  `SF_COVER(PoisonWriteBack, wb_valid_o && wb_poison_o && !wb_drop_o, clk_i, rst_ni)
  `SF_COVER(ScrubUeSkipped, arrive_q && arrive_skip, clk_i, rst_ni)
  `SF_COVER(AgedWait, wait_aged_o, clk_i, rst_ni)

endmodule
