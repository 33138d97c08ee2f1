// One side of the scheduler queue (reads or writes, host and maintenance entries).
// Each entry keeps its address, blocker and a cached row-hit bit, and an older-same-bank
// matrix gives every bank its oldest row hit and oldest request without comparing ages.
// Stage 1 of the pick is registered here: one column and one row candidate per bank,
// each qualified by the bank's timing and tagged with an age class for stage 2.
`include "sf_assert.svh"

module sf_sched_queue
  import sf_pkg::*;
  import sf_sched_pkg::*;
#(
    parameter int unsigned N          = NumRdEntries,
    parameter bit          IsWrite    = 1'b0,
    parameter int unsigned MaintN     = MaintRdDepth,
    parameter int unsigned IdxWidth   = $clog2(N),
    parameter int unsigned CountWidth = $clog2(N + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, port 0 host and port 1 maintenance
    input alloc_t [1:0] alloc_i,

    // Own entries picked, retired and returned
    input logic                issue_valid_i,
    input logic [IdxWidth-1:0] issue_idx_i,
    input logic                retire_valid_i,
    input logic [IdxWidth-1:0] retire_idx_i,
    input logic                requeue_valid_i,
    input logic [IdxWidth-1:0] requeue_idx_i,

    // Write entries picked, returned and retired, as seen by dependents
    input logic                  wr_issue_valid_i,
    input logic [WrIdxWidth-1:0] wr_issue_idx_i,
    input logic                  wr_requeue_valid_i,
    input logic [WrIdxWidth-1:0] wr_requeue_idx_i,
    input logic                  wr_retire_valid_i,
    input logic [WrIdxWidth-1:0] wr_retire_idx_i,

    // Youngest write per line (write side only)
    input  logic                                    young_clear_valid_i,
    input  logic       [IdxWidth-1:0]               young_clear_idx_i,
    input  dram_addr_t [         2:0]               lookup_addr_i,
    output logic       [         2:0]               lookup_found_o,
    output logic       [         2:0][IdxWidth-1:0] lookup_idx_o,
    output logic       [         2:0]               lookup_issued_o,

    // Row state changes applied to the cached hit bits
    input logic                     act_valid_i,
    input logic [FlatBankWidth-1:0] act_bank_i,
    input logic [     RowWidth-1:0] act_row_i,
    input logic [ NumFlatBanks-1:0] close_i,

    // Bank state and timing for stage 1
    input logic [NumFlatBanks-1:0] bank_open_i,
    input logic [NumFlatBanks-1:0] col_ok_i,
    input logic [NumFlatBanks-1:0] act_ok_i,
    input logic [NumFlatBanks-1:0] pre_ok_i,
    input logic                    age_tick_i,
    input logic [    AgeWidth-1:0] age_cap_i,

    // Entries the current write batch may pick
    input logic [N-1:0] batch_open_i,

    // Stage 1 results
    output logic [N-1:0] col_ready_o,
    output logic [N-1:0] col_top_o,
    output logic [N-1:0] col_over_o,
    output logic [N-1:0] row_ready_o,
    output logic [N-1:0] row_top_o,
    output logic [N-1:0] row_over_o,
    output logic [N-1:0] row_act_o,
    output logic [N-1:0] other_hit_o,
    output logic [N-1:0] pend_o,

    // Entry storage read by stage 2
    output dram_addr_t [N-1:0]                addr_o,
    output logic       [N-1:0][SlotWidth-1:0] slot_o,
    output logic       [N-1:0]                valid_o,

    // Summaries, registered
    output logic                  any_valid_o,
    output logic                  any_issued_o,
    output logic                  any_elig_o,
    output logic                  host_aged_o,
    output logic                  maint_aged_o,
    output logic [CountWidth-1:0] pend_count_o,
    output logic [CountWidth-1:0] maint_count_o,
    output logic [  MaxRanks-1:0] rank_busy_o,

    // No entry in the bank of the host request now being allocated
    output logic alloc_bank_idle_o
);

  // Entry state
  logic       [         N-1:0]                    valid_q;
  logic       [         N-1:0]                    issued_q;
  logic       [         N-1:0]                    hit_q;
  logic       [         N-1:0]                    walk_q;
  logic       [         N-1:0]                    young_q;
  logic       [         N-1:0]                    blk_valid_q;
  logic       [         N-1:0]                    blk_issued_q;
  logic       [         N-1:0][   WrIdxWidth-1:0] blk_idx_q;
  logic       [         N-1:0][     AgeWidth-1:0] age_q;
  dram_addr_t [         N-1:0]                    addr_q;
  logic       [         N-1:0][    SlotWidth-1:0] slot_q;

  // older_q[e][f]: f is older than e and in the same bank
  logic       [         N-1:0]                    older_q         [N];

  logic       [CountWidth-1:0]                    pend_count_q;
  logic       [CountWidth-1:0]                    maint_count_q;

  logic       [         N-1:0][FlatBankWidth-1:0] bank;
  logic       [           1:0][            N-1:0] alloc_hot;
  logic       [           1:0][            N-1:0] alloc_same_bank;

  for (genvar e = 0; e < N; e++) begin : g_bank
    assign bank[e]               = flat_bank(addr_q[e]);
    assign alloc_hot[0][e]       = alloc_i[0].valid && (int'(alloc_i[0].idx) == e);
    assign alloc_hot[1][e]       = alloc_i[1].valid && (int'(alloc_i[1].idx) == e);
    assign alloc_same_bank[0][e] = valid_q[e] && (bank[e] == flat_bank(alloc_i[0].addr));
    assign alloc_same_bank[1][e] = valid_q[e] && (bank[e] == flat_bank(alloc_i[1].addr));
  end

  // The blocker may be picked, returned or retired in the cycle we allocate
  logic [1:0] blk_valid_new;
  logic [1:0] blk_issued_new;
  for (genvar p = 0; p < 2; p++) begin : g_blk_new
    assign blk_valid_new[p]  = alloc_i[p].blk_valid
                            && !(wr_retire_valid_i && wr_retire_idx_i == alloc_i[p].blk_idx);
    assign blk_issued_new[p] = (alloc_i[p].blk_issued || (wr_issue_valid_i && wr_issue_idx_i == alloc_i[p].blk_idx))
                            && !(wr_requeue_valid_i && wr_requeue_idx_i == alloc_i[p].blk_idx);
  end

  logic same_bank_pair;
  assign same_bank_pair = flat_bank(alloc_i[0].addr) == flat_bank(alloc_i[1].addr);

  assign alloc_bank_idle_o = !(|alloc_same_bank[0]);

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      issued_q     <= '0;
      hit_q        <= '0;
      walk_q       <= '0;
      young_q      <= '0;
      blk_valid_q  <= '0;
      blk_issued_q <= '0;
      blk_idx_q    <= '0;
      age_q        <= '0;
      addr_q       <= '0;
      slot_q       <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_hot[0][e] || alloc_hot[1][e]) begin
          valid_q[e]      <= 1'b1;
          issued_q[e]     <= 1'b0;
          hit_q[e]        <= alloc_i[alloc_hot[1][e]].hit;
          walk_q[e]       <= alloc_i[alloc_hot[1][e]].walk;
          young_q[e]      <= IsWrite;
          blk_valid_q[e]  <= blk_valid_new[alloc_hot[1][e]];
          blk_issued_q[e] <= blk_issued_new[alloc_hot[1][e]];
          blk_idx_q[e]    <= alloc_i[alloc_hot[1][e]].blk_idx;
          age_q[e]        <= '0;
          addr_q[e]       <= alloc_i[alloc_hot[1][e]].addr;
          slot_q[e]       <= alloc_i[alloc_hot[1][e]].slot;
        end else begin
          if (retire_valid_i && retire_idx_i == IdxWidth'(e)) begin
            valid_q[e] <= 1'b0;
            young_q[e] <= 1'b0;
          end
          if (young_clear_valid_i && young_clear_idx_i == IdxWidth'(e)) begin
            young_q[e] <= 1'b0;
          end
          if (issue_valid_i && issue_idx_i == IdxWidth'(e)) begin
            issued_q[e] <= 1'b1;
          end
          if (requeue_valid_i && requeue_idx_i == IdxWidth'(e)) begin
            issued_q[e] <= 1'b0;
          end

          // Cached row hit
          if (act_valid_i && act_bank_i == bank[e]) begin
            hit_q[e] <= act_row_i == addr_q[e].row;
          end
          if (close_i[bank[e]]) begin
            hit_q[e] <= 1'b0;
          end

          // Blocker progress
          if (wr_issue_valid_i && wr_issue_idx_i == blk_idx_q[e]) begin
            blk_issued_q[e] <= 1'b1;
          end
          if (wr_requeue_valid_i && wr_requeue_idx_i == blk_idx_q[e]) begin
            blk_issued_q[e] <= 1'b0;
          end
          if (wr_retire_valid_i && wr_retire_idx_i == blk_idx_q[e]) begin
            blk_valid_q[e] <= 1'b0;
          end

          if (age_tick_i && valid_q[e] && !issued_q[e] && age_q[e] != '1) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
      end
    end
  end

  // A new entry is younger than every valid entry; its column is cleared for older rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < N; e++) begin
        older_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_hot[0][e]) begin
          older_q[e] <= alloc_same_bank[0];
        end else if (alloc_hot[1][e]) begin
          older_q[e] <= alloc_same_bank[1] | (alloc_i[0].valid && same_bank_pair ? alloc_hot[0] : '0);
        end else begin
          older_q[e] <= older_q[e] & ~alloc_hot[0] & ~alloc_hot[1];
        end
      end
    end
  end

  // Port 1 allocates maintenance entries only
  logic requeue_maint;
  logic issue_maint;
  assign requeue_maint = requeue_valid_i && requeue_idx_i >= IdxWidth'(N - MaintN);
  assign issue_maint   = issue_valid_i && issue_idx_i >= IdxWidth'(N - MaintN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_count_q  <= '0;
      maint_count_q <= '0;
    end else begin
      pend_count_q  <= pend_count_q + CountWidth'(alloc_i[0].valid) + CountWidth'(alloc_i[1].valid)
                    + CountWidth'(requeue_valid_i) - CountWidth'(issue_valid_i);
      maint_count_q <= maint_count_q + CountWidth'(alloc_i[1].valid) + CountWidth'(requeue_maint)
                    - CountWidth'(issue_maint);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: candidate per bank, then timing
  // ---------------------------------------------------------------------------

  logic [N-1:0]                 pend;
  logic [N-1:0]                 elig;
  logic [N-1:0]                 hit_elig;
  logic [N-1:0]                 hit_pend;
  logic [N-1:0]                 over;
  logic [N-1:0]                 col_ready_d;
  logic [N-1:0]                 row_ready_d;
  logic [N-1:0]                 row_act_d;
  logic [N-1:0]                 other_hit_d;
  logic [N-1:0][ClassWidth-1:0] age_class;

  assign pend     = valid_q & ~issued_q;
  assign elig     = pend & (~blk_valid_q | blk_issued_q) & batch_open_i;
  assign hit_elig = elig & hit_q;
  assign hit_pend = pend & hit_q;

  // Maintenance entries sit above the host entries, and each keeps whether it is a walk step.
  // Priority goes by source. A walk step goes first in its bank and across banks, because its
  // share is a requirement and its token bucket already caps what it takes. A scrub step goes
  // ahead of host requests younger than the age cap but behind those past it, so patrol at any
  // interval holds a host read back only until the read reaches the age cap.
  localparam int unsigned HostDepth = N - MaintN;

  logic [N-1:0] maint;
  logic [N-1:0] walk;
  logic [N-1:0] walk_elig;
  logic [N-1:0] scrub_elig;
  logic [N-1:0] aged;
  logic [N-1:0] aged_over_scrub;
  logic [N-1:0] walk_over_aged;

  for (genvar e = 0; e < N; e++) begin : g_maint
    assign maint[e] = e >= HostDepth;
  end
  assign walk       = maint & walk_q;
  assign walk_elig  = elig & walk;
  assign scrub_elig = elig & maint & ~walk_q;
  assign over       = walk_elig | aged;

  // Other entries of the same bank: the older ones are row e of the matrix, the younger ones
  // its column e. Stale bits of retired entries are masked by the valid bit in every use.
  logic [N-1:0] same_bank[N];
  for (genvar e = 0; e < N; e++) begin : g_same_bank
    for (genvar f = 0; f < N; f++) begin : g_other
      assign same_bank[e][f] = older_q[e][f] | older_q[f][e];
    end
  end

  for (genvar e = 0; e < N; e++) begin : g_stage1
    logic past_cap;
    logic older_hit;
    logic older_elig;
    logic bank_hit;
    logic bank_walk;
    logic bank_aged;
    logic bank_scrub;
    logic oldest_hit;
    logic oldest;
    logic oldest_walk;
    logic oldest_aged;
    logic oldest_scrub;
    logic first;
    logic cand_col;
    logic cand_row;
    logic open;

    assign past_cap     = age_q[e] >= age_cap_i;
    assign aged[e]      = elig[e] && past_cap;

    assign older_hit    = |(hit_elig & older_q[e]);
    assign older_elig   = |(elig & older_q[e]);
    assign bank_hit     = hit_elig[e] || |(hit_elig & same_bank[e]);
    assign oldest_hit   = hit_elig[e] && !older_hit;
    assign oldest       = elig[e] && !older_elig;

    assign bank_walk    = walk_elig[e] || |(walk_elig & same_bank[e]);
    assign bank_aged    = aged[e] || |(aged & same_bank[e]);
    assign bank_scrub   = scrub_elig[e] || |(scrub_elig & same_bank[e]);
    assign oldest_walk  = walk_elig[e] && !(|(walk_elig & older_q[e]));
    assign oldest_aged  = aged[e] && !(|(aged & older_q[e]));
    assign oldest_scrub = scrub_elig[e] && !(|(scrub_elig & older_q[e]));

    // Walk step first, then the oldest request past the cap, then a scrub step, then row hits
    always_comb begin
      if (bank_walk) begin
        first = oldest_walk;
      end else if (bank_aged) begin
        first = oldest_aged;
      end else begin
        first = oldest_scrub;
      end
      if (bank_walk || bank_aged || bank_scrub) begin
        cand_col = first && hit_elig[e];
        cand_row = first && !hit_elig[e];
      end else begin
        cand_col = oldest_hit;
        cand_row = oldest && !hit_elig[e] && !bank_hit;
      end
    end
    assign open               = bank_open_i[bank[e]];
    assign aged_over_scrub[e] = bank_scrub && !bank_walk && first && !maint[e];
    assign walk_over_aged[e]  = bank_aged && first && walk[e];

    assign col_ready_d[e]     = cand_col && col_ok_i[bank[e]];
    assign row_act_d[e]       = !open;
    assign row_ready_d[e]     = cand_row && (open ? pre_ok_i[bank[e]] : act_ok_i[bank[e]]);
    assign other_hit_d[e]     = |(hit_pend & same_bank[e]);

    // Age class: by source above the cap, else the log2 of the age
    always_comb begin
      age_class[e] = '0;
      for (int unsigned bit_idx = 0; bit_idx < AgeWidth; bit_idx++) begin
        if (age_q[e][bit_idx]) begin
          age_class[e] = (bit_idx + 1 > AgeClassMax) ? ClassWidth'(AgeClassMax)
                                                      : ClassWidth'(bit_idx + 1);
        end
      end
      if (walk[e]) begin
        age_class[e] = ClassWalk;
      end else if (past_cap) begin
        age_class[e] = ClassOverCap;
      end else if (maint[e]) begin
        age_class[e] = ClassScrub;
      end
    end
  end

  // Oldest class present among the ready candidates
  function automatic logic [N-1:0] top_class(input logic [N-1:0] ready,
                                             input logic [N-1:0][ClassWidth-1:0] cls);
    logic [(1<<ClassWidth)-1:0][N-1:0] by_class;
    logic [              N-1:0]        top;
    for (int unsigned c = 0; c < (1 << ClassWidth); c++) begin
      for (int unsigned e = 0; e < N; e++) begin
        by_class[c][e] = ready[e] && cls[e] == ClassWidth'(c);
      end
    end
    top = '0;
    for (int unsigned c = 0; c < (1 << ClassWidth); c++) begin
      if (|by_class[c]) begin
        top = by_class[c];
      end
    end
    return top;
  endfunction

  // The oldest class holds the walk steps when there are any, so a walk row candidate also
  // goes ahead of host requests past the cap in the row slot
  logic [N-1:0] row_top_d;
  assign row_top_d = top_class(row_ready_d, age_class);

  logic [N-1:0] col_top_d;
  assign col_top_d = top_class(col_ready_d, age_class);

  logic [MaxRanks-1:0] rank_busy_d;

  // One OR reduction per rank, so no chain runs through the entries
  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank_busy
    logic [N-1:0] in_rank;
    for (genvar e = 0; e < N; e++) begin : g_entry
      assign in_rank[e] = addr_q[e].rank == RankWidth'(unsigned'(r));
    end
    assign rank_busy_d[r] = |(pend & in_rank);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_ready_o  <= '0;
      col_top_o    <= '0;
      col_over_o   <= '0;
      row_ready_o  <= '0;
      row_top_o    <= '0;
      row_over_o   <= '0;
      row_act_o    <= '0;
      other_hit_o  <= '0;
      any_valid_o  <= 1'b0;
      any_issued_o <= 1'b0;
      any_elig_o   <= 1'b0;
      host_aged_o  <= 1'b0;
      maint_aged_o <= 1'b0;
      rank_busy_o  <= '0;
    end else begin
      col_ready_o  <= col_ready_d;
      col_top_o    <= col_top_d;
      col_over_o   <= col_top_d & over;
      row_ready_o  <= row_ready_d;
      row_top_o    <= row_top_d;
      row_over_o   <= row_top_d & over;
      row_act_o    <= row_act_d;
      other_hit_o  <= other_hit_d;
      any_valid_o  <= |valid_q;
      any_issued_o <= |(valid_q & issued_q);
      any_elig_o   <= |elig;
      host_aged_o  <= |(aged & ~maint);
      maint_aged_o <= |(aged & maint);
      rank_busy_o  <= rank_busy_d;
    end
  end

  assign addr_o        = addr_q;
  assign slot_o        = slot_q;
  assign valid_o       = valid_q;
  assign pend_count_o  = pend_count_q;
  assign maint_count_o = maint_count_q;
  assign pend_o        = pend;

  // ---------------------------------------------------------------------------
  // Youngest write to a line
  // ---------------------------------------------------------------------------

  if (IsWrite) begin : g_lookup
    for (genvar l = 0; l < 3; l++) begin : g_port
      logic [N-1:0] match;
      for (genvar f = 0; f < N; f++) begin : g_cmp
        assign match[f] = valid_q[f] && young_q[f] && (addr_q[f] == lookup_addr_i[l]);
      end
      assign lookup_found_o[l]  = |match;
      assign lookup_issued_o[l] = |(match & issued_q);
      // Each index bit is an OR reduction over the entries that have it set
      for (genvar i = 0; i < IdxWidth; i++) begin : g_idx_bit
        logic [N-1:0] has_bit;
        for (genvar f = 0; f < N; f++) begin : g_entry
          assign has_bit[f] = ((f >> i) % 2) == 1;
        end
        assign lookup_idx_o[l][i] = |(match & has_bit);
      end
      `SF_ASSERT(YoungestUnique, $onehot0(match), clk_i, rst_ni)
    end
  end else begin : g_no_lookup
    assign lookup_found_o  = '0;
    assign lookup_idx_o    = '0;
    assign lookup_issued_o = '0;
    logic unused_lookup;
    assign unused_lookup = ^{lookup_addr_i, young_clear_valid_i, young_clear_idx_i, young_q};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [N-1:0] retire_hot;
  logic [N-1:0] issue_hot;
  logic [N-1:0] requeue_hot;
  for (genvar e = 0; e < N; e++) begin : g_hot
    assign retire_hot[e]  = retire_valid_i && int'(retire_idx_i) == e;
    assign issue_hot[e]   = issue_valid_i && int'(issue_idx_i) == e;
    assign requeue_hot[e] = requeue_valid_i && int'(requeue_idx_i) == e;
  end

  `SF_ASSERT_NEVER(AllocBusyEntry, |((alloc_hot[0] | alloc_hot[1]) & valid_q), clk_i, rst_ni)
  `SF_ASSERT_NEVER(AllocSameEntry,
                   alloc_i[0].valid && alloc_i[1].valid && alloc_i[0].idx == alloc_i[1].idx, clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(IssueNotPending, |(issue_hot & ~pend), clk_i, rst_ni)
  `SF_ASSERT_NEVER(RetireNotIssued, |(retire_hot & ~(valid_q & issued_q)), clk_i, rst_ni)
  `SF_ASSERT_NEVER(RequeueNotIssued, |(requeue_hot & ~(valid_q & issued_q)), clk_i, rst_ni)
  `SF_ASSERT(PendCountExact, int'(pend_count_q) == $countones(pend), clk_i, rst_ni)
  `SF_ASSERT(MaintCountExact, int'(maint_count_q) == $countones(pend & maint), clk_i, rst_ni)
  `SF_ASSERT(HitOnlyOpen, (hit_q & valid_q & ~bank_open_hit(bank)) == '0, clk_i, rst_ni)
  `SF_COVER(OverAgeCandidate, |(row_ready_d & over), clk_i, rst_ni)
  `SF_COVER(AgedHostOverScrub, |aged_over_scrub, clk_i, rst_ni)
  `SF_COVER(WalkOverAgedHost, |(walk_over_aged & (col_ready_d | row_ready_d)), clk_i, rst_ni)

  function automatic logic [N-1:0] bank_open_hit(input logic [N-1:0][FlatBankWidth-1:0] banks);
    logic [N-1:0] open;
    for (int unsigned e = 0; e < N; e++) begin
      open[e] = bank_open_i[banks[e]];
    end
    return open;
  endfunction

endmodule
