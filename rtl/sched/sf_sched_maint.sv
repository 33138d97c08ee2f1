// Maintenance steps of one group: step table with the conflict check, the maintenance data
// buffer and step completion. A step holds read entry k, write entry k and data slot k from
// acceptance until its result is reported. A host write enqueued while the step's read is
// in flight marks the step dirty, and the write-back is then dropped in favour of the host.
`include "sf_assert.svh"

module sf_sched_maint
  import sf_pkg::*;
  import sf_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic accept_ok_i,

    // Step requests
    input  logic                       mnt_req_valid_i,
    input  mnt_req_t                   mnt_req_i,
    output logic                       mnt_req_ready_o,
    output logic                       accept_valid_o,
    output logic     [MdbIdxWidth-1:0] accept_slot_o,

    // Enqueue stage: maintenance read allocated, host write enqueued
    input logic                         read_alloc_valid_i,
    input logic       [MdbIdxWidth-1:0] read_alloc_slot_i,
    input logic                         host_wr_valid_i,
    input dram_addr_t                   host_wr_addr_i,
    input logic       [WdbIdxWidth-1:0] host_wr_idx_i,

    // Write-back entering the write queue
    output logic                         wb_valid_o,
    output logic                         wb_drop_o,
    output logic       [MdbIdxWidth-1:0] wb_slot_o,
    output dram_addr_t                   wb_addr_o,
    output logic                         wb_poison_o,

    // Retirements
    input logic                     wr_retire_valid_i,
    input logic                     wr_retire_maint_i,
    input logic [EntryIdxWidth-1:0] wr_retire_idx_i,

    // Data buffer
    input  logic                   mdb_wr_valid_i,
    input  logic [MdbIdxWidth-1:0] mdb_wr_slot_i,
    input  logic [  LineWidth-1:0] mdb_wr_data_i,
    input  logic                   mdb_wr_ue_i,
    input  logic                   mdb_wr_mismatch_i,
    input  logic                   mdb_rd_en_i,
    input  logic [MdbIdxWidth-1:0] mdb_rd_slot_i,
    output logic [  LineWidth-1:0] mdb_rd_data_o,

    // Results
    output logic                       mnt_done_valid_o,
    output mnt_done_t                  mnt_done_o,
    output mnt_kind_e [MaintDepth-1:0] kind_o,
    output logic                       busy_o
);

  // Step table
  logic        [ MaintDepth-1:0]                  busy_q;
  dram_addr_t  [ MaintDepth-1:0]                  addr_q;
  mnt_kind_e   [ MaintDepth-1:0]                  kind_q;
  logic        [ MaintDepth-1:0]                  conflict_q;
  logic        [ MaintDepth-1:0]                  dirty_q;
  logic        [ MaintDepth-1:0][WdbIdxWidth-1:0] dirty_idx_q;
  logic        [ MaintDepth-1:0]                  dirty_retired_q;
  logic        [ MaintDepth-1:0]                  dropped_q;
  logic        [ MaintDepth-1:0]                  poison_q;
  logic        [ MaintDepth-1:0]                  mismatch_q;
  logic        [ MaintDepth-1:0]                  done_q;
  mnt_result_e [ MaintDepth-1:0]                  result_q;

  // Write-back stage
  logic                                           wb_valid_q;
  logic        [MdbIdxWidth-1:0]                  wb_slot_q;
  logic                                           wb_ue_q;
  logic                                           wb_mismatch_q;

  // Acceptance
  logic        [ MaintDepth-1:0]                  free;
  logic                                           free_valid;
  logic        [ MaintDepth-1:0]                  free_onehot;
  logic        [MdbIdxWidth-1:0]                  free_slot;

  assign free = ~busy_q;

  sf_ffs #(
      .N(MaintDepth)
  ) u_free (
      .req_i       (free),
      .start_mask_i('0),
      .valid_o     (free_valid),
      .onehot_o    (free_onehot),
      .idx_o       (free_slot)
  );

  assign mnt_req_ready_o = free_valid && accept_ok_i;
  assign accept_valid_o  = mnt_req_valid_i && mnt_req_ready_o;
  assign accept_slot_o   = free_slot;

  // Host writes that land on a step with its read in flight
  logic [MaintDepth-1:0] host_hit;
  for (genvar k = 0; k < MaintDepth; k++) begin : g_conflict
    assign host_hit[k] = host_wr_valid_i && busy_q[k] && conflict_q[k] && addr_q[k] == host_wr_addr_i;
  end

  // A scrub leaves a UE line as it is, and only a rebuild step writes it back as poison
  logic wb_skip;

  assign wb_skip     = wb_ue_q && kind_q[wb_slot_q] != MNT_REBUILD;
  assign wb_valid_o  = wb_valid_q;
  assign wb_slot_o   = wb_slot_q;
  assign wb_addr_o   = addr_q[wb_slot_q];
  assign wb_poison_o = wb_ue_q;
  assign wb_drop_o   = dirty_q[wb_slot_q] || host_hit[wb_slot_q] || wb_skip;

  // Completion, one result per cycle
  logic                   done_valid;
  logic [ MaintDepth-1:0] done_onehot;
  logic [MdbIdxWidth-1:0] done_slot;

  sf_ffs #(
      .N(MaintDepth)
  ) u_done (
      .req_i       (done_q),
      .start_mask_i('0),
      .valid_o     (done_valid),
      .onehot_o    (done_onehot),
      .idx_o       (done_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_slot_q  <= '0;
      wb_ue_q    <= 1'b0;
      wb_mismatch_q <= 1'b0;
    end else begin
      wb_valid_q <= mdb_wr_valid_i;
      wb_slot_q  <= mdb_wr_slot_i;
      wb_ue_q    <= mdb_wr_ue_i;
      wb_mismatch_q <= mdb_wr_mismatch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      addr_q <= '0;
      for (int unsigned k = 0; k < MaintDepth; k++) begin
        kind_q[k]   <= MNT_SCRUB_PATROL;
        result_q[k] <= MNT_WRITTEN;
      end
      conflict_q      <= '0;
      dirty_q         <= '0;
      dirty_idx_q     <= '0;
      dirty_retired_q <= '0;
      dropped_q       <= '0;
      poison_q        <= '0;
      mismatch_q      <= '0;
      done_q          <= '0;
    end else begin
      for (int unsigned k = 0; k < MaintDepth; k++) begin
        if (accept_valid_o && free_onehot[k]) begin
          busy_q[k]          <= 1'b1;
          addr_q[k]          <= mnt_req_i.addr;
          kind_q[k]          <= mnt_req_i.kind;
          conflict_q[k]      <= 1'b0;
          dirty_q[k]         <= 1'b0;
          dirty_retired_q[k] <= 1'b0;
          dropped_q[k]       <= 1'b0;
          poison_q[k]        <= 1'b0;
          mismatch_q[k]      <= 1'b0;
          done_q[k]          <= 1'b0;
        end else begin
          if (read_alloc_valid_i && read_alloc_slot_i == MdbIdxWidth'(k)) begin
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

          // Data arrived: the write-back either enters the queue or is dropped
          if (wb_valid_q && wb_slot_q == MdbIdxWidth'(k)) begin
            conflict_q[k] <= 1'b0;
            poison_q[k]   <= wb_ue_q;
            mismatch_q[k] <= wb_mismatch_q;
            dropped_q[k]  <= wb_drop_o && !wb_skip;
            if (wb_skip) begin
              done_q[k]   <= 1'b1;
              result_q[k] <= MNT_UE;
            end
          end

          if (wr_retire_valid_i && wr_retire_maint_i && wr_retire_idx_i == EntryIdxWidth'(k)) begin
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
      .Depth(MdbDepth)
  ) u_mdb (
      .clk_i  (clk_i),
      .we_i   (mdb_wr_valid_i),
      .waddr_i(mdb_wr_slot_i),
      .wdata_i(mdb_wr_data_i),
      .re_i   (mdb_rd_en_i),
      .raddr_i(mdb_rd_slot_i),
      .rdata_o(mdb_rd_data_o)
  );

`ifndef SYNTHESIS
  // Host writes to a step's line after its read, tracked apart from the dirty flags
  logic [MaintDepth-1:0] read_queued_q;
  logic [MaintDepth-1:0] newer_write_q;
  logic [MaintDepth-1:0] newer_write;

  for (genvar k = 0; k < MaintDepth; k++) begin : g_newer
    assign newer_write[k] = newer_write_q[k] || (read_queued_q[k] && host_wr_valid_i
                                                 && host_wr_addr_i == addr_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_queued_q <= '0;
      newer_write_q <= '0;
    end else begin
      for (int unsigned k = 0; k < MaintDepth; k++) begin
        if (accept_valid_o && free_onehot[k]) begin
          read_queued_q[k] <= 1'b0;
          newer_write_q[k] <= 1'b0;
        end else begin
          read_queued_q[k] <= read_queued_q[k]
                              || (read_alloc_valid_i && read_alloc_slot_i == MdbIdxWidth'(k));
          newer_write_q[k] <= newer_write[k];
        end
      end
    end
  end

  `SF_ASSERT_NEVER(WritebackOverHostWrite, wb_valid_o && !wb_drop_o && newer_write[wb_slot_q],
                   clk_i, rst_ni)
  `SF_ASSERT_NEVER(CleanWritebackDropped,
                   wb_valid_o && wb_drop_o && !wb_skip && !newer_write[wb_slot_q], clk_i, rst_ni)
`endif

  `SF_ASSERT_NEVER(DataForIdleStep, mdb_wr_valid_i && !busy_q[mdb_wr_slot_i], clk_i, rst_ni)
  `SF_ASSERT_NEVER(DataTwice, wb_valid_q && !conflict_q[wb_slot_q], clk_i, rst_ni)
  `SF_ASSERT_NEVER(SlotOutOfRange, mdb_wr_valid_i && mdb_wr_slot_i >= MdbIdxWidth'(MdbDepth),
                   clk_i, rst_ni)
  `SF_COVER(DirtyDrop, wb_valid_q && wb_drop_o && !wb_skip, clk_i, rst_ni)
  `SF_COVER(PoisonWriteBack, wb_valid_q && wb_ue_q && !wb_drop_o, clk_i, rst_ni)
  `SF_COVER(ScrubUeSkipped, wb_valid_q && wb_skip, clk_i, rst_ni)

endmodule
