// Both queue sides of one group with stage 1 of the pick. Retirements and returns from the issue
// stage arrive as entry identifiers and are mapped to side indices here, and every entry ages
// in units of eight cycles.
`include "sf_assert.svh"

module sf_sched_sides
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned ReadDepth       = ReadQueueDepth,
    parameter  int unsigned WriteDepth      = WriteQueueDepth,
    parameter  int unsigned MaintReadDepth  = MaintRdDepth,
    parameter  int unsigned MaintWriteDepth = MaintWrDepth,
    localparam int unsigned RdEntries       = ReadDepth + MaintReadDepth,
    localparam int unsigned WrEntries       = WriteDepth + MaintWriteDepth,
    localparam int unsigned RdCountWidth    = $clog2(NumRdEntries + 1),
    localparam int unsigned WrCountWidth    = $clog2(NumWrEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the age cap is used
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t sched_cfg_i,

    // Registered picks
    input col_pick_t col_q_i,
    input row_pick_t row_q_i,

    // Retirement and retry from the issue stage
    input logic      rd_retire_valid_i,
    input entry_id_t rd_retire_i,
    input logic      wr_retire_valid_i,
    input entry_id_t wr_retire_i,
    input logic      col_requeue_valid_i,
    input entry_id_t col_requeue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation from the enqueue stage
    input alloc_t [           1:0] rd_alloc_i,
    input alloc_t [           1:0] wr_alloc_i,
    input logic                    young_clear_valid_i,
    input logic   [WrIdxWidth-1:0] young_clear_idx_i,

    // Youngest queued write to each line of the enqueue stage
    input  dram_addr_t [2:0]                 lookup_addr_i,
    output logic       [2:0]                 lookup_found_o,
    output logic       [2:0][WrIdxWidth-1:0] lookup_idx_o,
    output logic       [2:0]                 lookup_issued_o,

    // Bank state and timing
    input logic [NumFlatBanks-1:0] bank_close_i,
    input logic [NumFlatBanks-1:0] bank_open_i,
    input logic [NumFlatBanks-1:0] col_ok_rd_i,
    input logic [NumFlatBanks-1:0] col_ok_wr_i,
    input logic [NumFlatBanks-1:0] act_ok_i,
    input logic [NumFlatBanks-1:0] pre_ok_i,

    // Writes the current batch may pick
    input logic [WrEntries-1:0] wr_open_i,

    // Write events in side index space
    output logic                  issue_wr_o,
    output logic [WrIdxWidth-1:0] issue_wr_idx_o,
    output logic                  requeue_wr_o,
    output logic [WrIdxWidth-1:0] requeue_wr_idx_o,
    output logic                  retire_wr_o,

    // Read side
    output logic       [   RdEntries-1:0]                rd_col_ready_o,
    output logic       [   RdEntries-1:0]                rd_col_top_o,
    output logic       [   RdEntries-1:0]                rd_col_over_o,
    output logic       [   RdEntries-1:0]                rd_row_ready_o,
    output logic       [   RdEntries-1:0]                rd_row_top_o,
    output logic       [   RdEntries-1:0]                rd_row_over_o,
    output logic       [   RdEntries-1:0]                rd_row_act_o,
    output logic       [   RdEntries-1:0]                rd_other_hit_o,
    output dram_addr_t [   RdEntries-1:0]                rd_addr_o,
    output logic       [   RdEntries-1:0][SlotWidth-1:0] rd_slot_o,
    output logic       [   RdEntries-1:0]                rd_valid_o,
    output logic                                         rd_any_valid_o,
    output logic                                         rd_any_issued_o,
    output logic                                         rd_any_elig_o,
    output logic                                         rd_host_aged_o,
    output logic       [RdCountWidth-1:0]                rd_pend_count_o,
    output logic       [    MaxRanks-1:0]                rd_rank_busy_o,
    output logic                                         rd_bank_idle_o,

    // Write side
    output logic       [   WrEntries-1:0]                wr_col_ready_o,
    output logic       [   WrEntries-1:0]                wr_col_top_o,
    output logic       [   WrEntries-1:0]                wr_col_over_o,
    output logic       [   WrEntries-1:0]                wr_row_ready_o,
    output logic       [   WrEntries-1:0]                wr_row_top_o,
    output logic       [   WrEntries-1:0]                wr_row_over_o,
    output logic       [   WrEntries-1:0]                wr_row_act_o,
    output logic       [   WrEntries-1:0]                wr_other_hit_o,
    output dram_addr_t [   WrEntries-1:0]                wr_addr_o,
    output logic       [   WrEntries-1:0][SlotWidth-1:0] wr_slot_o,
    output logic       [   WrEntries-1:0]                wr_valid_o,
    output logic                                         wr_any_valid_o,
    output logic                                         wr_any_issued_o,
    output logic                                         wr_any_elig_o,
    output logic                                         wr_host_aged_o,
    output logic                                         wr_maint_aged_o,
    output logic       [WrCountWidth-1:0]                wr_maint_count_o,
    output logic       [   WrEntries-1:0]                wr_pend_o,
    output logic       [WrCountWidth-1:0]                wr_pend_count_o,
    output logic       [    MaxRanks-1:0]                wr_rank_busy_o
);

  logic                    rd_maint_aged;
  logic [RdCountWidth-1:0] rd_maint_count;
  logic [   RdEntries-1:0] rd_pend;
  logic                    wr_bank_idle;

  // Retire and requeue in side index space
  logic [  RdIdxWidth-1:0] retire_rd_idx;
  logic [  WrIdxWidth-1:0] retire_wr_idx;
  logic [  RdIdxWidth-1:0] requeue_rd_idx;
  logic                    retire_rd;
  logic                    requeue_rd;

  assign retire_rd = rd_retire_valid_i;
  assign retire_wr_o = wr_retire_valid_i;
  assign requeue_rd = col_requeue_valid_i && !col_requeue_i.write;
  assign requeue_wr_o = col_requeue_valid_i && col_requeue_i.write;
  assign retire_rd_idx  = rd_retire_i.maint ? RdIdxWidth'(ReadDepth) + RdIdxWidth'(rd_retire_i.idx)
                                            : RdIdxWidth'(rd_retire_i.idx);
  assign retire_wr_idx  = wr_retire_i.maint ? WrIdxWidth'(WriteDepth) + wr_retire_i.idx
                                            : wr_retire_i.idx;
  assign requeue_rd_idx = col_requeue_i.maint ? RdIdxWidth'(ReadDepth) + RdIdxWidth'(col_requeue_i.idx)
                                              : RdIdxWidth'(col_requeue_i.idx);
  assign requeue_wr_idx_o = col_requeue_i.maint ? WrIdxWidth'(WriteDepth) + col_requeue_i.idx
                                              : col_requeue_i.idx;

  logic act_event;
  assign issue_wr_o     = col_q_i.valid && col_q_i.write;
  assign issue_wr_idx_o = WrIdxWidth'(col_q_i.idx);
  assign act_event      = row_q_i.valid && row_q_i.cmd.op == ROW_ACT;

  // Age in units of eight cycles
  logic [AgeShift-1:0] age_prescale_q;
  logic                age_tick;
  logic [AgeWidth-1:0] age_cap;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_prescale_q <= '0;
    end else begin
      age_prescale_q <= age_prescale_q + 1'b1;
    end
  end
  assign age_tick = age_prescale_q == '1;
  assign age_cap  = AgeWidth'(sched_cfg_i.age_cap >> AgeShift);

  // Read side

  logic [2:0]                 rd_lookup_found;
  logic [2:0][RdIdxWidth-1:0] rd_lookup_idx;
  logic [2:0]                 rd_lookup_issued;

  sf_sched_queue #(
      .N         (RdEntries),
      .IsWrite   (1'b0),
      .MaintN    (MaintReadDepth),
      .IdxWidth  (RdIdxWidth),
      .CountWidth(RdCountWidth)
  ) u_rd_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (rd_alloc_i),
      .issue_valid_i      (col_q_i.valid && !col_q_i.write),
      .issue_idx_i        (col_q_i.idx),
      .retire_valid_i     (retire_rd),
      .retire_idx_i       (retire_rd_idx),
      .requeue_valid_i    (requeue_rd),
      .requeue_idx_i      (requeue_rd_idx),
      .wr_issue_valid_i   (issue_wr_o),
      .wr_issue_idx_i     (issue_wr_idx_o),
      .wr_requeue_valid_i (requeue_wr_o),
      .wr_requeue_idx_i   (requeue_wr_idx_o),
      .wr_retire_valid_i  (retire_wr_o),
      .wr_retire_idx_i    (retire_wr_idx),
      .young_clear_valid_i(1'b0),
      .young_clear_idx_i  ('0),
      .lookup_addr_i      ('0),
      .lookup_found_o     (rd_lookup_found),
      .lookup_idx_o       (rd_lookup_idx),
      .lookup_issued_o    (rd_lookup_issued),
      .act_valid_i        (act_event),
      .act_bank_i         ({row_q_i.cmd.rank, row_q_i.cmd.bg, row_q_i.cmd.bank}),
      .act_row_i          (row_q_i.cmd.row),
      .close_i            (bank_close_i),
      .bank_open_i        (bank_open_i),
      .col_ok_i           (col_ok_rd_i),
      .act_ok_i           (act_ok_i),
      .pre_ok_i           (pre_ok_i),
      .age_tick_i         (age_tick),
      .age_cap_i          (age_cap),
      .batch_open_i       ('1),
      .col_ready_o        (rd_col_ready_o),
      .col_top_o          (rd_col_top_o),
      .col_over_o         (rd_col_over_o),
      .row_ready_o        (rd_row_ready_o),
      .row_top_o          (rd_row_top_o),
      .row_over_o         (rd_row_over_o),
      .row_act_o          (rd_row_act_o),
      .other_hit_o        (rd_other_hit_o),
      .addr_o             (rd_addr_o),
      .slot_o             (rd_slot_o),
      .valid_o            (rd_valid_o),
      .any_valid_o        (rd_any_valid_o),
      .any_issued_o       (rd_any_issued_o),
      .any_elig_o         (rd_any_elig_o),
      .host_aged_o        (rd_host_aged_o),
      .maint_aged_o       (rd_maint_aged),
      .maint_count_o      (rd_maint_count),
      .pend_o             (rd_pend),
      .pend_count_o       (rd_pend_count_o),
      .rank_busy_o        (rd_rank_busy_o),
      .alloc_bank_idle_o  (rd_bank_idle_o)
  );

  // Write side

  sf_sched_queue #(
      .N         (WrEntries),
      .IsWrite   (1'b1),
      .MaintN    (MaintWriteDepth),
      .IdxWidth  (WrIdxWidth),
      .CountWidth(WrCountWidth)
  ) u_wr_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (wr_alloc_i),
      .issue_valid_i      (issue_wr_o),
      .issue_idx_i        (issue_wr_idx_o),
      .retire_valid_i     (retire_wr_o),
      .retire_idx_i       (retire_wr_idx),
      .requeue_valid_i    (requeue_wr_o),
      .requeue_idx_i      (requeue_wr_idx_o),
      .wr_issue_valid_i   (issue_wr_o),
      .wr_issue_idx_i     (issue_wr_idx_o),
      .wr_requeue_valid_i (requeue_wr_o),
      .wr_requeue_idx_i   (requeue_wr_idx_o),
      .wr_retire_valid_i  (retire_wr_o),
      .wr_retire_idx_i    (retire_wr_idx),
      .young_clear_valid_i(young_clear_valid_i),
      .young_clear_idx_i  (young_clear_idx_i),
      .lookup_addr_i      (lookup_addr_i),
      .lookup_found_o     (lookup_found_o),
      .lookup_idx_o       (lookup_idx_o),
      .lookup_issued_o    (lookup_issued_o),
      .act_valid_i        (act_event),
      .act_bank_i         ({row_q_i.cmd.rank, row_q_i.cmd.bg, row_q_i.cmd.bank}),
      .act_row_i          (row_q_i.cmd.row),
      .close_i            (bank_close_i),
      .bank_open_i        (bank_open_i),
      .col_ok_i           (col_ok_wr_i),
      .act_ok_i           (act_ok_i),
      .pre_ok_i           (pre_ok_i),
      .age_tick_i         (age_tick),
      .age_cap_i          (age_cap),
      .batch_open_i       (wr_open_i),
      .col_ready_o        (wr_col_ready_o),
      .col_top_o          (wr_col_top_o),
      .col_over_o         (wr_col_over_o),
      .row_ready_o        (wr_row_ready_o),
      .row_top_o          (wr_row_top_o),
      .row_over_o         (wr_row_over_o),
      .row_act_o          (wr_row_act_o),
      .other_hit_o        (wr_other_hit_o),
      .addr_o             (wr_addr_o),
      .slot_o             (wr_slot_o),
      .valid_o            (wr_valid_o),
      .any_valid_o        (wr_any_valid_o),
      .any_issued_o       (wr_any_issued_o),
      .any_elig_o         (wr_any_elig_o),
      .host_aged_o        (wr_host_aged_o),
      .maint_aged_o       (wr_maint_aged_o),
      .maint_count_o      (wr_maint_count_o),
      .pend_o             (wr_pend_o),
      .pend_count_o       (wr_pend_count_o),
      .rank_busy_o        (wr_rank_busy_o),
      .alloc_bank_idle_o  (wr_bank_idle)
  );

  logic unused;
  assign unused = ^{rd_maint_aged, rd_maint_count, rd_pend, wr_bank_idle, rd_lookup_found, rd_lookup_idx,
                    rd_lookup_issued};

endmodule
