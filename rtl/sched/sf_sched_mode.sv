// Read and write modes of one group. Writes go out in batches: read mode ends when host writes
// reach the high watermark, when the write-backs waiting in the step table reach the trigger,
// when a write or the oldest waiting write-back passes the age cap or when the reads are down
// to a trickle. The batch then drains the host writes above the low watermark and the
// write-backs that were waiting at its start, which take their write entries as it goes.
`include "sf_assert.svh"

module sf_sched_mode
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter int unsigned WriteDepth = WriteQueueDepth,
    parameter int unsigned MaintWriteDepth = MaintWrDepth,
    parameter int unsigned StepDepth = MaintDepth,
    localparam int unsigned WbTrigger = wb_trigger(StepDepth),
    localparam int unsigned WrEntries = WriteDepth + MaintWriteDepth,
    localparam int unsigned WrSelWidth = $clog2(WrEntries),
    localparam int unsigned RdCountWidth = $clog2(NumRdEntries + 1),
    localparam int unsigned WrCountWidth = $clog2(NumWrEntries + 1),
    localparam int unsigned WaitSumWidth = StepCountWidth + WrCountWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the drain settings and the index of the registered pick are used
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t sched_cfg_i,
    input col_pick_t  col_q_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Writes picked again or returned by a retry
    input logic                  issue_wr_i,
    input logic [WrIdxWidth-1:0] issue_wr_idx_i,
    input logic                  requeue_wr_i,
    input logic [WrIdxWidth-1:0] requeue_wr_idx_i,

    // Queue summaries
    input logic                    rd_any_elig_i,
    input logic                    rd_host_aged_i,
    input logic [RdCountWidth-1:0] rd_pend_count_i,
    input logic                    wr_any_elig_i,
    input logic                    wr_host_aged_i,
    input logic                    wr_maint_aged_i,
    input logic [WrCountWidth-1:0] wr_pend_count_i,
    input logic [WrCountWidth-1:0] wr_maint_count_i,
    input logic [   WrEntries-1:0] wr_pend_i,

    // Write-backs waiting in the step table, and the one drained in this cycle
    input  logic [StepCountWidth-1:0] wb_wait_count_i,
    input  logic                      wb_wait_aged_i,
    input  logic                      wb_wait_any_i,
    input  logic                      wb_wait_ready_i,
    input  logic                      wb_take_i,
    input  logic                      wb_alloc_i,
    input  logic [    WrIdxWidth-1:0] wb_alloc_idx_i,
    output logic                      wb_drain_o,

    output logic                 write_mode_o,
    output logic                 read_hold_o,
    output logic [WrEntries-1:0] wr_open_o,

    // For level 2 of the pick: host writes of the batch still open, and for level 1 the mode,
    // the batch and the host writes it counts as they stand in the next cycle
    output logic                 host_open_o,
    output logic                 write_mode_next_o,
    output logic [WrEntries-1:0] wr_open_next_o,
    output logic [WrEntries-1:0] wr_counted_next_o
);

  // ---------------------------------------------------------------------------
  // Writes returned by a retry
  // ---------------------------------------------------------------------------

  // A returned write may have reached some channels and not others, so no read of either side
  // goes out until every returned write has been picked again. A torn stripe read in between
  // fails the parity check, or rebuilds wrong data with a channel erased.
  logic [WrEntries-1:0] wr_returned_q;
  logic [WrEntries-1:0] wr_returned_d;
  logic                 read_hold_q;

  always_comb begin
    wr_returned_d = wr_returned_q;
    if (issue_wr_i) begin
      wr_returned_d[issue_wr_idx_i[WrSelWidth-1:0]] = 1'b0;
    end
    if (requeue_wr_i) begin
      wr_returned_d[requeue_wr_idx_i[WrSelWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_returned_q <= '0;
      read_hold_q   <= 1'b0;
    end else begin
      wr_returned_q <= wr_returned_d;
      read_hold_q   <= |wr_returned_d;
    end
  end

  logic rd_elig_open;
  logic rd_aged_open;

  assign rd_elig_open = rd_any_elig_i && !read_hold_q;
  assign rd_aged_open = rd_host_aged_i && !read_hold_q;

  // ---------------------------------------------------------------------------
  // Batch contents
  // ---------------------------------------------------------------------------

  logic                      write_mode_q;
  logic [               5:0] batch_q;
  logic [               5:0] write_len_q;
  logic                      read_long;
  logic                      batch_done;
  logic                      batch_long;
  logic [     WrEntries-1:0] batch_mask_q;
  logic [     WrEntries-1:0] batch_mask_d;
  logic [  WrCountWidth-1:0] host_left_q;
  logic [  WrCountWidth-1:0] host_left_d;
  logic [StepCountWidth-1:0] wb_left_q;
  logic [StepCountWidth-1:0] wb_left_d;
  logic [     WrEntries-1:0] maint_part;
  logic [     WrEntries-1:0] unseen_wr;
  logic [     WrEntries-1:0] batch_pend;
  logic [  WrCountWidth-1:0] host_pend;
  logic [  WrCountWidth-1:0] host_above;
  logic [  WrCountWidth-1:0] host_floor;
  logic [  WrCountWidth-1:0] host_min;
  logic                      host_picked;
  logic                      host_open;
  logic                      batch_empty;
  logic                      wb_batch_left;
  logic                      snapshot;
  logic                      trickle;

  for (genvar e = 0; e < WrEntries; e++) begin : g_maint_part
    assign maint_part[e] = e >= WriteDepth;
  end

  // The queue counts a pick as issued one cycle after col_q. We work from registered picks
  // only, so a write picked in this cycle is taken into a new batch and leaves it next cycle.
  always_comb begin
    unseen_wr = '0;
    if (col_q_i.valid && col_q_i.write) begin
      unseen_wr[col_q_i.idx[WrSelWidth-1:0]] = 1'b1;
    end
  end

  assign host_picked = col_q_i.valid && col_q_i.write && !maint_part[col_q_i.idx[WrSelWidth-1:0]]
                    && batch_mask_q[col_q_i.idx[WrSelWidth-1:0]];
  assign batch_pend = wr_pend_i & ~unseen_wr;
  assign host_pend   = wr_pend_count_i - wr_maint_count_i
                     - WrCountWidth'(col_q_i.valid && col_q_i.write
                                     && !maint_part[col_q_i.idx[WrSelWidth-1:0]]);
  assign host_above = (host_pend > sched_cfg_i.wr_lo_wm) ? host_pend - sched_cfg_i.wr_lo_wm : '0;
  assign host_min    = (host_pend < WrCountWidth'(sched_cfg_i.min_batch))
                     ? host_pend : WrCountWidth'(sched_cfg_i.min_batch);
  // Reads down to a trickle are held back by their return slots, not by the writes, so a batch
  // they start takes every host write pending at its start rather than one minimum batch
  assign host_floor = trickle ? host_pend : wr_host_aged_i ? host_min : '0;

  // The last host write of the count may still sit in col_q, so it closes the host part at once
  assign host_open = host_left_q > WrCountWidth'(host_picked);
  assign wr_open_o   = !write_mode_q ? '1
                     : (batch_mask_q & (host_open ? '1 : maint_part)) | wr_returned_q;
  assign wb_batch_left = (batch_mask_q & maint_part & ~unseen_wr) != '0 || wb_left_q != '0;
  assign batch_empty = !host_open && !wb_batch_left;
  assign wb_drain_o = write_mode_q && wb_left_q != '0;

  // ---------------------------------------------------------------------------
  // Mode switch
  // ---------------------------------------------------------------------------

  // Each side runs at least min_batch column commands unless it has nothing left to send, and
  // four minimum batches while it holds over-age requests itself. A side down to a trickle
  // gives way to a full other side, so a read port held back by its return slots does not keep
  // the bus half idle. Under a full write stream the high watermark is met again as soon as a
  // batch ends, so it ends a read phase only once the reads have had as many slots as the last
  // batch of writes. Otherwise the reads would get min_batch slots per turnaround pair against
  // a whole batch of writes. Over-age reads or a read trickle never cut a batch short while
  // write-backs of it are left, because those would start the next batch right away and the
  // two modes would alternate in short phases.
  logic own_elig;
  logic other_elig;
  logic own_aged;
  logic other_aged;
  logic wr_aged;
  logic host_due;
  logic wb_due;
  logic wr_elig;
  logic patient;
  logic switch_mode;

  // Write-backs in the table count as writes, or a group that only reads would never drain them.
  // A batch whose write-backs wait for maintenance write entries keeps write mode, because
  // those entries free up as the batch's own writes retire.
  assign wr_aged = wr_host_aged_i || wr_maint_aged_i || wb_wait_aged_i;
  assign wr_elig = wr_any_elig_i || wb_wait_ready_i || (wb_drain_o && wb_wait_any_i);
  assign own_elig = write_mode_q ? wr_elig : rd_elig_open;
  assign other_elig = write_mode_q ? rd_elig_open : wr_elig;
  assign own_aged = write_mode_q ? wr_aged : rd_aged_open;
  assign other_aged = write_mode_q ? rd_aged_open : wr_aged;
  assign host_due = host_pend >= sched_cfg_i.wr_hi_wm;
  // Maintenance writes still pending outside a batch (returned by a retry, or left by a batch
  // that gave way to over-age reads) wait for the trigger like those in the table
  assign wb_due = WaitSumWidth'(wb_wait_count_i) + WaitSumWidth'(wr_maint_count_i)
               >= WaitSumWidth'(WbTrigger);
  assign trickle = write_mode_q
      ? wr_pend_count_i < WrCountWidth'(sched_cfg_i.min_batch)
        && rd_pend_count_i >= RdCountWidth'(sched_cfg_i.min_batch)
      : rd_pend_count_i < RdCountWidth'(sched_cfg_i.min_batch)
        && wr_pend_count_i >= WrCountWidth'(sched_cfg_i.min_batch);
  assign batch_done = batch_q >= sched_cfg_i.min_batch;
  assign batch_long = 8'(batch_q) >= {sched_cfg_i.min_batch, 2'b00} || batch_q == '1;
  assign patient = !own_aged || batch_long;
  assign read_long = batch_q >= write_len_q;
  assign switch_mode = write_mode_q
      ? other_elig && (!own_elig || batch_empty
                       || (batch_done && patient && !wb_batch_left && (other_aged || trickle)))
      : other_elig && (!own_elig || (batch_done && patient
                                     && (wb_due || other_aged || trickle || (read_long && host_due))));

  // A batch is taken when read mode ends, and again in every write-mode cycle without an
  // eligible read, so that a group that only writes drains every write it holds
  assign snapshot = write_mode_q ? !rd_elig_open : switch_mode;

  always_comb begin
    batch_mask_d = batch_mask_q;
    host_left_d  = host_left_q;
    wb_left_d    = wb_left_q - StepCountWidth'(wb_take_i);
    if (snapshot) begin
      batch_mask_d = batch_pend;
      wb_left_d    = wb_wait_count_i - StepCountWidth'(wb_take_i);
      if (!rd_elig_open) begin
        host_left_d = (host_above != '0) ? host_above : host_pend;
      end else begin
        host_left_d = (host_above > host_floor) ? host_above : host_floor;
      end
    end else if (col_q_i.valid && col_q_i.write && batch_mask_q[col_q_i.idx[WrSelWidth-1:0]]) begin
      batch_mask_d[col_q_i.idx[WrSelWidth-1:0]] = 1'b0;
      if (host_picked && host_left_q != '0) begin
        host_left_d = host_left_q - 1'b1;
      end
    end
    if (wb_alloc_i) begin
      batch_mask_d[wb_alloc_idx_i[WrSelWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q <= 1'b0;
      batch_q      <= '0;
      write_len_q  <= '0;
      batch_mask_q <= '0;
      host_left_q  <= '0;
      wb_left_q    <= '0;
    end else begin
      batch_mask_q <= batch_mask_d;
      host_left_q  <= host_left_d;
      wb_left_q    <= wb_left_d;
      if (switch_mode) begin
        write_mode_q <= !write_mode_q;
        batch_q      <= '0;
        if (write_mode_q) begin
          write_len_q <= batch_q;
        end
      end else if (col_q_i.valid && batch_q != '1) begin
        batch_q <= batch_q + 1'b1;
      end
    end
  end

  assign write_mode_o = write_mode_q;
  assign host_open_o = !write_mode_q || host_open;

  // Level 1 takes the host count as not yet exhausted. Level 2 drops the counted writes once
  // the batch has sent its host writes, which the pick between the two levels may complete.
  assign write_mode_next_o = write_mode_q ^ switch_mode;
  assign wr_open_next_o = write_mode_next_o ? batch_mask_d | wr_returned_d : '1;
  assign wr_counted_next_o = ~maint_part & ~wr_returned_d;

  logic unused;
  assign unused = ^{issue_wr_idx_i, requeue_wr_idx_i, wb_alloc_idx_i};
  assign read_hold_o = read_hold_q;

  `SF_ASSERT_NEVER(BatchMemberIssued, |(batch_mask_q & ~wr_pend_i & ~unseen_wr), clk_i, rst_ni)
  `SF_COVER(BatchByWriteBacks, !write_mode_q && switch_mode && wb_due && !host_due, clk_i, rst_ni)
  `SF_ASSERT_NEVER(TakeOutsideBatch, wb_take_i && wb_left_q == '0, clk_i, rst_ni)
  `SF_COVER(BatchByAge, !write_mode_q && switch_mode && wb_wait_aged_i && rd_elig_open, clk_i,
            rst_ni)
  `SF_COVER(BatchEnds, write_mode_q && switch_mode && batch_empty, clk_i, rst_ni)

endmodule
