// Formal harness of the maintenance dirty check at a small table size, watching one step slot
module sf_formal_maint
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter  int unsigned LineBits     = 2,
    parameter  int unsigned Depth        = 4,
    parameter  int unsigned RdDepth      = 2,
    parameter  int unsigned WrDepth      = 2,
    localparam int unsigned StepIdxWidth = $clog2(Depth),
    localparam int unsigned RdEntryWidth = $clog2(RdDepth),
    localparam int unsigned WrEntryWidth = $clog2(WrDepth),
    localparam int unsigned CountWidth   = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched slot, held for the whole run
    input logic [StepIdxWidth-1:0] watch_i,

    // Step requests and the enqueue stage
    input logic                        accept_ok_i,
    input logic                        mnt_req_valid_i,
    input logic      [   LineBits-1:0] mnt_line_i,
    input mnt_kind_e                   mnt_kind_i,
    input logic      [  RdDepth-1:0] rd_entry_valid_i,
    input logic                        read_alloc_valid_i,
    input logic      [StepIdxWidth-1:0] read_alloc_slot_i,
    input logic                        host_wr_valid_i,
    input logic      [   LineBits-1:0] host_wr_line_i,
    input logic      [WdbIdxWidth-1:0] host_wr_idx_i,

    // Write batches and the age cap
    input logic        drain_i,
    input logic [11:0] age_cap_i,

    // Retirements and read data
    input logic                     wr_retire_valid_i,
    input logic                     wr_retire_maint_i,
    input logic [EntryIdxWidth-1:0] wr_retire_idx_i,
    input logic                     mdb_wr_valid_i,
    input logic [  StepIdxWidth-1:0] mdb_wr_slot_i,
    input logic                     mdb_wr_ue_i
);

  // Lines differ only in their lowest column bits
  mnt_req_t   mnt_req;
  dram_addr_t host_wr_addr;

  assign mnt_req.addr = dram_addr_t'(DramAddrWidth'(mnt_line_i));
  assign mnt_req.kind = mnt_kind_i;
  assign host_wr_addr = dram_addr_t'(DramAddrWidth'(host_wr_line_i));

  // Write entries that hold a write-back, so that only those retire
  logic [WrDepth-1:0] wr_held_q;

  logic                             mnt_req_ready;
  logic                             accept_valid;
  logic       [    StepIdxWidth-1:0] accept_slot;
  logic       [RdEntryWidth-1:0] accept_entry;
  logic       [ CountWidth-1:0] wait_count;
  logic                             wait_aged;
  logic                             wait_any;
  logic                             wait_ready;
  logic                             wb_valid;
  logic                             wb_drop;
  logic       [    StepIdxWidth-1:0] wb_slot;
  logic       [WrEntryWidth-1:0] wb_entry;
  dram_addr_t                       wb_addr;
  logic                             wb_poison;
  logic       [      LineWidth-1:0] mdb_rd_data;
  logic                             mnt_done_valid;
  mnt_done_t                        mnt_done;
  mnt_kind_e  [     Depth-1:0] kind;
  logic                             busy;

  sf_sched_maint #(
      .Depth  (Depth),
      .RdDepth(RdDepth),
      .WrDepth(WrDepth)
  ) u_maint (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_ok_i       (accept_ok_i),
      .age_cap_i         (age_cap_i),
      .mnt_req_valid_i   (mnt_req_valid_i),
      .mnt_req_i         (mnt_req),
      .mnt_req_ready_o   (mnt_req_ready),
      .accept_valid_o    (accept_valid),
      .accept_slot_o     (accept_slot),
      .accept_entry_o    (accept_entry),
      .rd_entry_valid_i  (rd_entry_valid_i),
      .wr_entry_valid_i  (wr_held_q),
      .read_alloc_valid_i(read_alloc_valid_i),
      .read_alloc_slot_i (read_alloc_slot_i),
      .host_wr_valid_i   (host_wr_valid_i),
      .host_wr_addr_i    (host_wr_addr),
      .host_wr_idx_i     (host_wr_idx_i),
      .drain_i           (drain_i),
      .wait_count_o      (wait_count),
      .wait_aged_o       (wait_aged),
      .wait_any_o        (wait_any),
      .wait_ready_o      (wait_ready),
      .wb_valid_o        (wb_valid),
      .wb_drop_o         (wb_drop),
      .wb_slot_o         (wb_slot),
      .wb_entry_o        (wb_entry),
      .wb_addr_o         (wb_addr),
      .wb_poison_o       (wb_poison),
      .wr_retire_valid_i (wr_retire_valid_i),
      .wr_retire_maint_i (wr_retire_maint_i),
      .wr_retire_idx_i   (wr_retire_idx_i),
      .mdb_wr_valid_i    (mdb_wr_valid_i),
      .mdb_wr_slot_i     (mdb_wr_slot_i),
      .mdb_wr_data_i     ('0),
      .mdb_wr_ue_i       (mdb_wr_ue_i),
      .mdb_wr_mismatch_i (1'b0),
      .mdb_rd_en_i       (1'b0),
      .mdb_rd_slot_i     ('0),
      .mdb_rd_data_o     (mdb_rd_data),
      .mnt_done_valid_o  (mnt_done_valid),
      .mnt_done_o        (mnt_done),
      .kind_o            (kind),
      .busy_o            (busy)
  );

  logic maint_retire;
  assign maint_retire = wr_retire_valid_i && wr_retire_maint_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_held_q <= '0;
    end else begin
      if (maint_retire) begin
        wr_held_q[WrEntryWidth'(wr_retire_idx_i)] <= 1'b0;
      end
      if (wb_valid && !wb_drop) begin
        wr_held_q[wb_entry] <= 1'b1;
      end
    end
  end

  // Events of the watched slot
  logic accept_watch;
  logic read_watch;
  logic data_watch;
  logic decide_watch;
  logic retire_watch;

  assign accept_watch = accept_valid && accept_slot == watch_i;
  assign read_watch   = read_alloc_valid_i && read_alloc_slot_i == watch_i;
  assign data_watch   = mdb_wr_valid_i && mdb_wr_slot_i == watch_i;
  assign decide_watch = wb_valid && wb_slot == watch_i;

  // Watched step
  logic                            step_q;
  logic      [       LineBits-1:0] line_q;
  logic                            read_q;
  logic                            data_q;
  logic                            newer_q;
  logic                            waited_q;
  logic                            queued_q;
  logic      [WrEntryWidth-1:0] entry_q;
  logic                            newer_now;

  assign newer_now    = newer_q || (read_q && host_wr_valid_i && host_wr_line_i == line_q);
  assign retire_watch = maint_retire && queued_q
                     && WrEntryWidth'(wr_retire_idx_i) == entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q   <= 1'b0;
      line_q   <= '0;
      read_q   <= 1'b0;
      data_q   <= 1'b0;
      newer_q  <= 1'b0;
      waited_q <= 1'b0;
      queued_q <= 1'b0;
      entry_q  <= '0;
    end else if (accept_watch) begin
      step_q   <= 1'b1;
      line_q   <= mnt_line_i;
      read_q   <= 1'b0;
      data_q   <= 1'b0;
      newer_q  <= 1'b0;
      waited_q <= 1'b0;
      queued_q <= 1'b0;
    end else begin
      if (read_watch) read_q <= 1'b1;
      if (data_watch) data_q <= 1'b1;
      newer_q <= newer_now;
      if (data_q && !decide_watch && host_wr_valid_i && host_wr_line_i == line_q) begin
        waited_q <= 1'b1;
      end
      if (decide_watch && !wb_drop) begin
        queued_q <= 1'b1;
        entry_q  <= wb_entry;
      end
      if (retire_watch) queued_q <= 1'b0;
    end
  end

  // The step's write-back enters the write queue exactly when no host write to its line was
  // enqueued after its read, up to and including the cycle of its drain
  dram_addr_t line_addr;
  logic       enter_ok;
  logic       keep_ok;

  assign line_addr     = dram_addr_t'(DramAddrWidth'(line_q));
  assign enter_ok      = !(decide_watch && !wb_drop && newer_now);
  assign keep_ok       = !(decide_watch && wb_drop && !newer_now);

`ifdef FORMAL
  logic                   started_q = 1'b0;
  logic [StepIdxWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
  end

  // Reset in the first cycle, then the scheduler's contract on the watched slot
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (watch_i == watch_q);
    if (rst_ni) begin
      assume (!read_watch || (step_q && !read_q && !accept_watch));
      assume (!data_watch || (read_q && !data_q));
      assume (!maint_retire || wr_held_q[WrEntryWidth'(wr_retire_idx_i)]);
      assume (!maint_retire || wr_retire_idx_i < EntryIdxWidth'(WrDepth));
    end
  end

  NoWritebackOverHostWrite_A: assert property (@(posedge clk_i) !rst_ni || enter_ok);
  CleanWritebackKept_A: assert property (@(posedge clk_i) !rst_ni || keep_ok);
  WritebackLine_A: assert property (@(posedge clk_i)
                                    !rst_ni || !decide_watch || wb_addr == line_addr);
  DirtyDrop_C: cover property (@(posedge clk_i) rst_ni && decide_watch && wb_drop && newer_now);
  DirtyWhileWaiting_C: cover property (@(posedge clk_i)
                                       rst_ni && decide_watch && wb_drop && waited_q);
  DirtyInDrainCycle_C: cover property (@(posedge clk_i)
                                       rst_ni && decide_watch && wb_drop && !newer_q);
  Poison_C: cover property (@(posedge clk_i) rst_ni && decide_watch && !wb_drop && wb_poison);
  Reused_C: cover property (@(posedge clk_i) rst_ni && accept_watch && step_q);
`else
  NoWritebackOverHostWrite_A: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                               decide_watch && newer_now |-> wb_drop);
  CleanWritebackKept_A: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         decide_watch && wb_drop |-> newer_now);
  WritebackLine_A: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    decide_watch |-> wb_addr == line_addr);
`endif

  logic unused;
  assign unused = ^{mnt_req_ready, accept_entry, wait_count, wait_aged, wait_any, wait_ready, mdb_rd_data,
                    mnt_done_valid, mnt_done, kind, busy};

endmodule
