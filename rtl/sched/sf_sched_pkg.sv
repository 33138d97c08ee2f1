// Scheduler-internal sizes and records
package sf_sched_pkg;
  import sf_pkg::*;

  // Queue sides: host entries first, maintenance entries above them
  localparam int unsigned NumRdEntries = ReadQueueDepth + MaintRdDepth;
  localparam int unsigned NumWrEntries = WriteQueueDepth + MaintWrDepth;
  localparam int unsigned MaintRdIdxWidth = $clog2(MaintRdDepth);
  localparam int unsigned MaintWrIdxWidth = $clog2(MaintWrDepth);
  localparam int unsigned StepCountWidth = $clog2(MaintDepth + 1);

  // Write-backs waiting in the step table that start a write batch. A reduced step table
  // takes half its depth, or the trigger could never be reached.
  localparam int unsigned WbTriggerMax = 50;

  function automatic int unsigned wb_trigger(input int unsigned step_depth);
    return (step_depth / 2 < WbTriggerMax) ? step_depth / 2 : WbTriggerMax;
  endfunction

  localparam int unsigned RdIdxWidth = $clog2(NumRdEntries);
  localparam int unsigned WrIdxWidth = $clog2(NumWrEntries);
  localparam int unsigned SideIdxWidth = RdIdxWidth;

  // Banks flattened as {rank, bank group, bank}
  localparam int unsigned FlatBankWidth = RankWidth + BgWidth + BankWidth;
  localparam int unsigned NumFlatBanks = 1 << FlatBankWidth;
  localparam int unsigned RankBgWidth = RankWidth + BgWidth;
  localparam int unsigned NumRankBgs = 1 << RankBgWidth;

  // Timing counters hold the cycles left before a command may be picked
  localparam int unsigned CntWidth = 10;
  typedef logic [CntWidth-1:0] cnt_t;

  // Entry age in units of 2**AgeShift cycles
  localparam int unsigned AgeShift = 3;
  localparam int unsigned AgeWidth = 9;
  localparam int unsigned AgeClassMax = 6;

  // Stage-2 classes above the host age classes, by source
  localparam int unsigned ClassWidth = 4;
  localparam logic [ClassWidth-1:0] ClassWalk = '1;
  localparam logic [ClassWidth-1:0] ClassOverCap = ClassWidth'((1 << ClassWidth) - 2);
  localparam logic [ClassWidth-1:0] ClassScrub = ClassWidth'((1 << ClassWidth) - 3);

  // Rank-level command priority in the row slot
  typedef enum logic [1:0] {
    RANK_NONE   = 2'd0,
    RANK_LOW    = 2'd1,
    RANK_NORMAL = 2'd2,
    RANK_FORCED = 2'd3
  } rank_level_e;

  // Entry allocated from the enqueue stage into a queue side, with its blocker
  typedef struct packed {
    logic                    valid;
    logic [SideIdxWidth-1:0] idx;
    dram_addr_t              addr;
    logic [SlotWidth-1:0]    slot;
    logic                    blk_valid;
    logic [WrIdxWidth-1:0]   blk_idx;
    logic                    blk_issued;
    logic                    hit;
    logic                    walk;
  } alloc_t;

  // Column pick as registered for the issue stage and the state update
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [SideIdxWidth-1:0] idx;
    logic                    ap;
    dram_addr_t              addr;
  } col_pick_t;

  // Row pick; bank_level marks ACT and PRE taken from a queue entry
  typedef struct packed {
    logic                    valid;
    logic                    bank_level;
    logic                    from_write;
    logic [SideIdxWidth-1:0] idx;
    phy_row_t                cmd;
  } row_pick_t;

  // Group winners registered by level 1 of stage 2, one per rank and bank group
  typedef struct packed {
    logic                    valid;
    logic [SideIdxWidth-1:0] idx;
    logic [BankWidth-1:0]    bank;
    logic                    top;
    logic                    over;
    logic                    other_hit;
    logic                    counted;
  } col_win_t;

  typedef struct packed {
    logic                    valid;
    logic [SideIdxWidth-1:0] idx;
    logic [BankWidth-1:0]    bank;
    logic                    top;
    logic                    over;
    logic                    act;
    logic                    counted;
  } row_win_t;

  // Busy masks of stage 2 against the picks its candidates have not seen. The column masks hold
  // the spacings within a rank, and the rank-switch spacing (RTR, RTW to another rank) is kept
  // per rank apart from them.
  typedef struct packed {
    logic [1:0][NumFlatBanks-1:0]      col;
    logic [1:0][MaxRanks-1:0]          switch_rank;
    logic [NumFlatBanks-1:0]           act;
    logic [NumFlatBanks-1:0]           pre;
    logic [MaxRanks-1:0]               level;
    logic [MaxRanks-1:0]               any;
    logic [MaxRanks-1:0][MaxBanks-1:0] index;
    logic [MaxRanks-1:0]               ppd;
  } busy_t;

  // Helpers take whole records and read a few fields of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FlatBankWidth-1:0] flat_bank(input dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction

  // Counter value after one cycle, with a new spacing of k cycles from a pick two cycles ago
  function automatic cnt_t cnt_next(input cnt_t cnt, input cnt_t k);
    cnt_t dec;
    cnt_t load;
    dec  = (cnt == '0) ? '0 : cnt - 1'b1;
    load = (k > cnt_t'(2)) ? k - cnt_t'(2) : '0;
    return (load > dec) ? load : dec;
  endfunction

  function automatic cnt_t cnt_dec(input cnt_t cnt);
    return (cnt == '0) ? '0 : cnt - 1'b1;
  endfunction

  function automatic logic row_is_rank_level(input row_op_e op);
    return !(op inside {ROW_NOP, ROW_ACT, ROW_PRE});
  endfunction

  function automatic logic row_is_same_bank(input row_op_e op);
    return op inside {ROW_PRESB, ROW_REFSB, ROW_RFMSB};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
