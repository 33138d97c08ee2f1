// Random legal steps for the dirty-check harness, so its SVA and the module's run in simulation
module tb_formal_maint;
  import sf_pkg::*;
  import sf_sched_pkg::*;

  localparam int unsigned Cycles = 50000;
  localparam int unsigned LineBits = 2;
  localparam int unsigned Depth = 8;
  localparam int unsigned RdDepth = 4;
  localparam int unsigned WrDepth = 4;
  localparam int unsigned StepIdxWidth = $clog2(Depth);

  typedef enum int {
    SlotIdle,
    SlotRead,
    SlotData,
    SlotWait,
    SlotQueued
  } slot_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic      [ StepIdxWidth-1:0] watch;
  logic                          accept_ok;
  logic                          mnt_req_valid;
  logic      [     LineBits-1:0] mnt_line;
  mnt_kind_e                     mnt_kind;
  logic      [      RdDepth-1:0] rd_entry_valid;
  logic                          read_alloc_valid;
  logic      [ StepIdxWidth-1:0] read_alloc_slot;
  logic                          host_wr_valid;
  logic      [     LineBits-1:0] host_wr_line;
  logic      [  WdbIdxWidth-1:0] host_wr_idx;
  logic                          drain;
  logic      [             11:0] age_cap;
  logic                          wr_retire_valid;
  logic                          wr_retire_maint;
  logic      [EntryIdxWidth-1:0] wr_retire_idx;
  logic                          mdb_wr_valid;
  logic      [ StepIdxWidth-1:0] mdb_wr_slot;
  logic                          mdb_wr_ue;

  sf_formal_maint #(
      .LineBits(LineBits),
      .Depth   (Depth),
      .RdDepth (RdDepth),
      .WrDepth (WrDepth)
  ) u_harness (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .watch_i           (watch),
      .accept_ok_i       (accept_ok),
      .mnt_req_valid_i   (mnt_req_valid),
      .mnt_line_i        (mnt_line),
      .mnt_kind_i        (mnt_kind),
      .rd_entry_valid_i  (rd_entry_valid),
      .read_alloc_valid_i(read_alloc_valid),
      .read_alloc_slot_i (read_alloc_slot),
      .host_wr_valid_i   (host_wr_valid),
      .host_wr_line_i    (host_wr_line),
      .host_wr_idx_i     (host_wr_idx),
      .drain_i           (drain),
      .age_cap_i         (age_cap),
      .wr_retire_valid_i (wr_retire_valid),
      .wr_retire_maint_i (wr_retire_maint),
      .wr_retire_idx_i   (wr_retire_idx),
      .mdb_wr_valid_i    (mdb_wr_valid),
      .mdb_wr_slot_i     (mdb_wr_slot),
      .mdb_wr_ue_i       (mdb_wr_ue)
  );

  // Each slot follows the scheduler: read enqueued the cycle after acceptance, data some cycles
  // later, a wait for a batch, and a queued write-back retired some cycles after its drain
  slot_state_e state[Depth];
  logic held[WrDepth];
  int unsigned steps;
  int unsigned dropped;
  int unsigned start;
  logic accepted;
  logic [StepIdxWidth-1:0] accepted_slot;

  initial begin
    accept_ok        = 1'b0;
    mnt_req_valid    = 1'b0;
    mnt_line         = '0;
    mnt_kind         = MNT_REBUILD;
    rd_entry_valid   = '0;
    read_alloc_valid = 1'b0;
    read_alloc_slot  = '0;
    host_wr_valid    = 1'b0;
    host_wr_line     = '0;
    host_wr_idx      = '0;
    drain            = 1'b0;
    age_cap          = 12'd64;
    wr_retire_valid  = 1'b0;
    wr_retire_maint  = 1'b0;
    wr_retire_idx    = '0;
    mdb_wr_valid     = 1'b0;
    mdb_wr_slot      = '0;
    mdb_wr_ue        = 1'b0;
    accepted         = 1'b0;
    accepted_slot    = '0;
    steps            = 0;
    dropped          = 0;
    foreach (state[k]) state[k] = SlotIdle;
    foreach (held[e]) held[e] = 1'b0;
    watch = StepIdxWidth'($urandom_range(Depth - 1));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Read allocation one cycle after acceptance
      read_alloc_valid = accepted;
      read_alloc_slot  = accepted_slot;

      accept_ok        = ($urandom_range(7) != 0);
      mnt_req_valid    = ($urandom_range(2) == 0);
      mnt_line         = LineBits'($urandom());
      mnt_kind         = mnt_kind_e'($urandom_range(2));
      rd_entry_valid   = RdDepth'($urandom()) & RdDepth'($urandom());

      host_wr_valid    = ($urandom_range(2) == 0);
      host_wr_line     = LineBits'($urandom());
      host_wr_idx      = WdbIdxWidth'($urandom_range(3));

      // Batches come and go
      if ($urandom_range(15) == 0) drain = !drain;

      // Data for one slot whose read is queued
      mdb_wr_valid = 1'b0;
      mdb_wr_slot  = '0;
      mdb_wr_ue    = 1'b0;
      start        = $urandom_range(Depth - 1);
      for (int unsigned i = 0; i < Depth; i++) begin
        int unsigned k;
        k = (start + i) % Depth;
        if (!mdb_wr_valid && state[k] == SlotData && $urandom_range(3) == 0) begin
          mdb_wr_valid = 1'b1;
          mdb_wr_slot  = StepIdxWidth'(k);
          mdb_wr_ue    = ($urandom_range(7) == 0);
        end
      end

      // Retire a write entry that holds a write-back, or else a host write
      wr_retire_valid = 1'b0;
      wr_retire_maint = 1'b0;
      wr_retire_idx   = '0;
      start           = $urandom_range(WrDepth - 1);
      for (int unsigned i = 0; i < WrDepth; i++) begin
        int unsigned e;
        e = (start + i) % WrDepth;
        if (!wr_retire_valid && held[e] && $urandom_range(7) == 0) begin
          wr_retire_valid = 1'b1;
          wr_retire_maint = 1'b1;
          wr_retire_idx   = EntryIdxWidth'(e);
        end
      end
      if (!wr_retire_valid && $urandom_range(1) == 0) begin
        wr_retire_valid = 1'b1;
        wr_retire_idx   = EntryIdxWidth'($urandom_range(3));
      end

      // Outcomes of this cycle, just before its clock edge
      #4;
      accepted      = u_harness.accept_valid;
      accepted_slot = u_harness.accept_slot;
      if (accepted) begin
        state[accepted_slot] = SlotRead;
        steps++;
      end
      if (read_alloc_valid) state[read_alloc_slot] = SlotData;
      if (mdb_wr_valid) state[mdb_wr_slot] = SlotWait;
      if (wr_retire_valid && wr_retire_maint) held[wr_retire_idx] = 1'b0;
      if (u_harness.wb_valid) begin
        state[u_harness.wb_slot] = u_harness.wb_drop ? SlotIdle : SlotQueued;
        if (u_harness.wb_drop) begin
          dropped++;
        end else begin
          held[u_harness.wb_entry] = 1'b1;
        end
      end
    end

    if (steps < 1000 || dropped < 100) begin
      $display("FAIL tb_formal_maint: %0d steps, %0d dropped write-backs", steps, dropped);
      $fatal(1);
    end
    $display("PASS tb_formal_maint (%0d cycles, %0d steps, %0d dropped)", Cycles, steps, dropped);
    $finish;
  end

endmodule
