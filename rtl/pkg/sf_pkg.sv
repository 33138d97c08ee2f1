// Shared parameters, types and configuration structs of Saalfeld-RAIM
package sf_pkg;

  // Array shape
  localparam int unsigned NumPorts        = 4;
  localparam int unsigned NumGroups       = 2;
  localparam int unsigned NumChannels     = 5;
  localparam int unsigned NumDataChannels = 4;
  localparam int unsigned ParityChannel   = 4;
  localparam int unsigned NumDevices      = 10;
  localparam int unsigned NumCodewords    = 8;
  localparam int unsigned MaxRanks        = 4;
  localparam int unsigned MaxBankGroups   = 8;
  localparam int unsigned MaxBanks        = 4;
  localparam int unsigned MaxBanksTotal   = MaxRanks * MaxBankGroups * MaxBanks;

  // Host side
  localparam int unsigned AxiAddrWidth    = 48;
  localparam int unsigned AxiDataWidth    = 1024;
  localparam int unsigned AxiIdWidthDflt  = 8;
  localparam int unsigned LineBytes       = 256;
  localparam int unsigned LineOffsetBits  = 8;
  localparam int unsigned LineWidth       = 2048;
  localparam int unsigned LineAddrWidth   = AxiAddrWidth - LineOffsetBits;
  localparam int unsigned PortReadDepth   = 128;
  localparam int unsigned PortWriteDepth  = 64;

  // Data path widths
  localparam int unsigned BeatWidth       = 40;
  localparam int unsigned BurstBeats      = 16;
  localparam int unsigned BurstWidth      = BeatWidth * BurstBeats;
  localparam int unsigned ChanDataWidth   = 512;
  localparam int unsigned SymbolWidth     = 8;

  // Buffers and queues per group
  localparam int unsigned ReadQueueDepth  = 128;
  localparam int unsigned WriteQueueDepth = 64;
  localparam int unsigned MaintDepth      = 128;
  localparam int unsigned MaintRdDepth    = 32;
  localparam int unsigned MaintWrDepth    = 32;
  localparam int unsigned RrbDepth        = 128;
  localparam int unsigned WdbDepth        = 64;
  localparam int unsigned MdbDepth        = 128;
  localparam int unsigned ReplayDepth     = 64;
  localparam int unsigned InitListDepth   = 256;
  localparam int unsigned InitEntryWidth  = 64;
  localparam int unsigned ErrorLogDepth   = 32;

  // Aligner records. A read lives at most 64 cycles, one more than the largest alert_window or
  // rd_lat_max.
  localparam int unsigned AlignDepth      = 64;

  localparam int unsigned RrbIdxWidth     = $clog2(RrbDepth);
  localparam int unsigned WdbIdxWidth     = $clog2(WdbDepth);
  localparam int unsigned MdbIdxWidth     = $clog2(MdbDepth);
  // A maintenance write carries its poison flag above the data buffer line
  localparam int unsigned SlotWidth       = (RrbIdxWidth > MdbIdxWidth) ? RrbIdxWidth
                                                                        : MdbIdxWidth + 1;
  localparam int unsigned EntryIdxWidth   = $clog2(ReadQueueDepth);
  localparam int unsigned InitAddrWidth   = $clog2(InitListDepth);
  localparam int unsigned InitRetireLanes = 2;

  // DRAM address fields at their widest
  localparam int unsigned RankWidth       = 2;
  localparam int unsigned BgWidth         = 3;
  localparam int unsigned BankWidth       = 2;
  localparam int unsigned RowWidth        = 18;
  localparam int unsigned ColWidth        = 7;
  localparam int unsigned MapSelWidth     = 6;

  // Position of an init-list command: entry and rank
  localparam int unsigned InitPosWidth    = InitAddrWidth + RankWidth;

  // Address key: per-channel factor, and the line coordinates that the hash carries
  localparam logic [NumChannels-1:0][7:0] KeyChanFactor = {8'h0f, 8'h08, 8'h04, 8'h02, 8'h01};
  localparam int unsigned KeyWordWidth    = RankWidth + BgWidth + BankWidth + RowWidth + ColWidth;
  localparam int unsigned KeyNibble       = KeyWordWidth / NumCodewords;

  // Register-bus widths
  localparam int unsigned ApbAddrWidth    = 16;
  localparam int unsigned RegAddrWidth    = 12;

  // ---------------------------------------------------------------------------
  // PHY commands
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PRESB = 4'd3,
    ROW_PREAB = 4'd4,
    ROW_REFAB = 4'd5,
    ROW_REFSB = 4'd6,
    ROW_RFMAB = 4'd7,
    ROW_RFMSB = 4'd8,
    ROW_PDE   = 4'd9,
    ROW_PDX   = 4'd10,
    ROW_SRE   = 4'd11,
    ROW_SRX   = 4'd12
  } row_op_e;

  typedef enum logic [2:0] {
    COL_NOP = 3'd0,
    COL_RD  = 3'd1,
    COL_WR  = 3'd2,
    COL_MRR = 3'd3,
    COL_MRW = 3'd4
  } col_op_e;

  typedef struct packed {
    row_op_e              op;
    logic [RankWidth-1:0] rank;
    logic [BgWidth-1:0]   bg;
    logic [BankWidth-1:0] bank;
    logic [RowWidth-1:0]  row;
  } phy_row_t;

  typedef struct packed {
    col_op_e              op;
    logic                 ap;
    logic [RankWidth-1:0] rank;
    logic [BgWidth-1:0]   bg;
    logic [BankWidth-1:0] bank;
    logic [ColWidth-1:0]  col;
    logic [7:0]           mr_addr;
    logic [7:0]           mr_data;
  } phy_col_t;

  // ---------------------------------------------------------------------------
  // Requests and tags
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [RankWidth-1:0] rank;
    logic [BgWidth-1:0]   bg;
    logic [BankWidth-1:0] bank;
    logic [RowWidth-1:0]  row;
    logic [ColWidth-1:0]  col;
  } dram_addr_t;

  localparam int unsigned DramAddrWidth = $bits(dram_addr_t);

  // Physical line order of the rebuild walk, bank group lowest
  typedef struct packed {
    logic [RankWidth-1:0] rank;
    logic [RowWidth-1:0]  row;
    logic [ColWidth-1:0]  col;
    logic [BankWidth-1:0] bank;
    logic [BgWidth-1:0]   bg;
  } walk_pos_t;

  // Host read into a group: destination is a read return buffer slot
  typedef struct packed {
    dram_addr_t                   addr;
    logic [RrbIdxWidth-1:0]       slot;
    logic [$clog2(NumPorts)-1:0]  port;
  } host_rd_req_t;

  // Host write into a group: its line already sits in write data buffer slot
  typedef struct packed {
    dram_addr_t                   addr;
    logic [WdbIdxWidth-1:0]       slot;
    logic [$clog2(NumPorts)-1:0]  port;
  } host_wr_req_t;

  typedef enum logic [1:0] {
    MNT_SCRUB_PATROL = 2'd0,
    MNT_SCRUB_DEMAND = 2'd1,
    MNT_REBUILD      = 2'd2
  } mnt_kind_e;

  // Maintenance step: read a line, then write the corrected line back as a full stripe
  typedef struct packed {
    dram_addr_t addr;
    mnt_kind_e  kind;
  } mnt_req_t;

  typedef enum logic [1:0] {
    MNT_WRITTEN   = 2'd0,
    MNT_DIRTY     = 2'd1,
    MNT_UE        = 2'd2,
    MNT_CLEAN     = 2'd3
  } mnt_result_e;

  typedef struct packed {
    dram_addr_t  addr;
    mnt_kind_e   kind;
    mnt_result_e result;
    logic        mismatch;
  } mnt_done_t;

  // Destination of read data: host return slot or maintenance data slot, with the step kind
  typedef struct packed {
    logic                 maint;
    mnt_kind_e            kind;
    logic [SlotWidth-1:0] slot;
  } rd_tag_t;

  // Queue entry that a command belongs to
  typedef struct packed {
    logic                     write;
    logic                     maint;
    logic [EntryIdxWidth-1:0] idx;
  } entry_id_t;

  // Column command from the scheduler to the issue stage
  typedef struct packed {
    col_op_e              op;
    logic                 ap;
    dram_addr_t           addr;
    logic                 maint;
    mnt_kind_e            kind;
    logic [SlotWidth-1:0] slot;
    entry_id_t            entry;
  } sched_col_t;

  // Command from the init-list player
  typedef struct packed {
    logic                   row_slot;
    phy_row_t               row;
    phy_col_t               col;
    logic [NumChannels-1:0] chan_mask;
  } inj_cmd_t;

  // Expected read record from the issue stage to the aligner
  typedef struct packed {
    logic                   mrr;
    rd_tag_t                tag;
    dram_addr_t             addr;
    logic [NumChannels-1:0] expect_mask;
    logic [NumChannels-1:0] erase_mask;
  } exp_rd_t;

  // Stripe from the aligner to the decoders
  typedef struct packed {
    rd_tag_t                tag;
    dram_addr_t             addr;
    logic [NumChannels-1:0] erase_mask;
    logic [NumChannels-1:0] missing_mask;
  } stripe_meta_t;

  // Write line on its way to the encoders
  typedef struct packed {
    dram_addr_t             addr;
    logic                   poison;
  } wr_meta_t;

  // ---------------------------------------------------------------------------
  // Decode results
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                           valid;
    logic [3:0]                     dev;
  } mark_t;

  // Marks of one group: rank x channel x two
  typedef mark_t [MaxRanks-1:0][NumChannels-1:0][1:0] group_marks_t;

  // Per-channel result of the decoders for one stripe
  typedef struct packed {
    logic [NumCodewords-1:0]        ue;
    logic [NumCodewords-1:0]        corr;
    logic [NumCodewords-1:0][3:0]   corr_dev;
    logic                           suspect;
    logic                           marks_used;
    mark_t [1:0]                    marks;
  } chan_dec_t;

  typedef enum logic [1:0] {
    CH_OK_CLEAN  = 2'd0,
    CH_OK_CORR   = 2'd1,
    CH_ERASED    = 2'd2,
    CH_MISSING   = 2'd3
  } chan_result_e;

  // Reader of a line, as the error log's SOURCE field gives it
  typedef enum logic [1:0] {
    SRC_HOST    = 2'd0,
    SRC_PATROL  = 2'd1,
    SRC_DEMAND  = 2'd2,
    SRC_REBUILD = 2'd3
  } read_src_e;

  // One decode event per line and group, for the RAS unit
  typedef struct packed {
    read_src_e                         source;
    dram_addr_t                        addr;
    chan_result_e [NumChannels-1:0]    chan_result;
    logic [NumChannels-1:0][3:0]       corr_dev;
    logic [NumChannels-1:0]            multi_dev;
    logic [NumChannels-1:0]            suspect;
    logic [NumChannels-1:0]            rebuilt;
    logic                              mismatch;
    logic                              unblamed;
    logic                              ue;
  } dec_event_t;

  // Read line returned by the data path
  typedef struct packed {
    rd_tag_t tag;
    logic    slverr;
  } rd_ret_meta_t;

  // ---------------------------------------------------------------------------
  // Channel state, retry, errors
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CH_HEALTHY    = 2'd0,
    CH_KILLED     = 2'd1,
    CH_ISOLATED   = 2'd2,
    CH_REBUILDING = 2'd3
  } chan_state_e;

  typedef enum logic [2:0] {
    ERR_CE          = 3'd0,
    ERR_UE          = 3'd1,
    ERR_MISMATCH    = 3'd2,
    ERR_ORPHAN_DATA = 3'd3,
    ERR_ALERT       = 3'd4,
    ERR_CHAN_KILL   = 3'd5,
    ERR_MARK        = 3'd6,
    ERR_REBUILD     = 3'd7
  } err_type_e;

  // End of a rebuild, completed or stopped by a second kill
  typedef struct packed {
    logic       valid;
    logic [2:0] chan;
    logic       stopped;
  } rebuild_end_t;

  // Refresh and RFM demand of one rank, from the refresh unit to the scheduler
  typedef struct packed {
    logic                                       ref_due;
    logic                                       ref_pullin;
    logic                                       ref_urgent;
    logic                                       ref_same_bank;
    logic [BankWidth-1:0]                       ref_bank;
    logic                                       rfm_due;
    logic                                       rfm_urgent;
    logic                                       rfm_same_bank;
    logic [BgWidth-1:0]                         rfm_bg;
    logic [BankWidth-1:0]                       rfm_bank;
    logic [MaxBankGroups-1:0][MaxBanks-1:0]     act_block;
  } refresh_req_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } page_policy_e;

  typedef struct packed {
    logic       two_dimms;
    logic       two_ranks;
    logic [1:0] bg_log2;
    logic [1:0] bank_log2;
    logic [4:0] row_bits;
  } pop_cfg_t;

  typedef struct packed {
    logic [MapSelWidth-1:0]                group_sel;
    logic [RankWidth-1:0][MapSelWidth-1:0] rank_sel;
    logic [BgWidth-1:0][MapSelWidth-1:0]   bg_sel;
    logic [BankWidth-1:0][MapSelWidth-1:0] bank_sel;
    logic [RowWidth-1:0][MapSelWidth-1:0]  row_sel;
    logic [ColWidth-1:0][MapSelWidth-1:0]  col_sel;
    logic [BgWidth-1:0][RowWidth-1:0]      bg_xor;
    logic [BankWidth-1:0][RowWidth-1:0]    bank_xor;
  } map_cfg_t;

  // Command-to-command spacings in controller cycles
  typedef struct packed {
    logic [7:0]  rcd;
    logic [7:0]  rp;
    logic [7:0]  ras;
    logic [7:0]  rc;
    logic [7:0]  rrd_s;
    logic [7:0]  rrd_l;
    logic [7:0]  faw;
    logic [7:0]  ccd_s;
    logic [7:0]  ccd_l;
    logic [7:0]  ccd_l_wr;
    logic [7:0]  wtr_s;
    logic [7:0]  wtr_l;
    logic [7:0]  rtw;
    logic [7:0]  rtr;
    logic [7:0]  wr;
    logic [7:0]  rtp;
    logic [7:0]  ppd;
    logic [7:0]  refsbrd;
    logic [7:0]  xp;
    logic [7:0]  cpded;
    logic [7:0]  mrd;
    logic [7:0]  mrw;
    logic [7:0]  mrr;
    logic [9:0]  rfc1;
    logic [9:0]  rfcsb;
    logic [9:0]  rfm;
    logic [9:0]  rfmsb;
    logic [9:0]  xs;
    logic [15:0] refi;
  } timing_cfg_t;

  typedef struct packed {
    logic        same_bank;
    logic [3:0]  postpone_max;
    logic [3:0]  pullin_max;
    logic [9:0]  raa_imt;
    logic [9:0]  raa_mmt;
    logic [9:0]  raa_ref_dec;
    logic [15:0] hot_threshold;
    logic [12:0] window_refs;
  } refresh_cfg_t;

  typedef struct packed {
    logic [6:0]          wr_hi_wm;
    logic [6:0]          wr_lo_wm;
    logic [5:0]          min_batch;
    logic [11:0]         age_cap;
    page_policy_e        page_policy;
    logic [11:0]         pd_idle;
    logic [MaxRanks-1:0] sr_req;
  } sched_cfg_t;

  typedef struct packed {
    logic [4:0] wrdata_lat;
    logic [5:0] rd_lat_max;
    logic [5:0] alert_window;
    logic [5:0] ca_window;
    logic [3:0] retry_limit;
  } phy_cfg_t;

  typedef struct packed {
    logic                          enable;
    logic [NumPorts-1:0][7:0]      rd_floor;
    logic [NumPorts-1:0][7:0]      rd_cap;
  } host_cfg_t;

  typedef struct packed {
    logic [15:0] dev_threshold;
    logic [15:0] dev_leak_interval;
    logic [15:0] chan_threshold;
    logic [15:0] chan_leak_interval;
    logic        auto_mark_en;
    logic        auto_kill_en;
    logic        patrol_en;
    logic [15:0] patrol_interval;
    logic        demand_en;
    logic [7:0]  demand_cap;
  } ras_cfg_t;

  typedef struct packed {
    logic                            init_start;
    logic [InitAddrWidth:0]          init_len;
    logic                            rebuild_start;
    logic [2:0]                      rebuild_chan;
    logic [6:0]                      rebuild_share;
  } rebuild_cfg_t;

  typedef struct packed {
    logic                                     init_busy;
    logic                                     init_done;
    logic                                     rebuild_busy;
    logic                                     rebuild_done;
    logic [NumGroups-1:0][NumChannels-1:0][7:0] mrr_value;
    logic [NumGroups-1:0][31:0]               walk_pos;
  } rebuild_status_t;

  // Register sub-bus from the APB block to unit-owned register windows
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [RegAddrWidth-1:0] addr;
    logic [31:0]             wdata;
  } reg_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Multiply by x in GF(2^8) with polynomial 0x11D
  function automatic logic [7:0] gf_xtime(input logic [7:0] a);
    return {a[6:0], 1'b0} ^ (a[7] ? 8'h1d : 8'h00);
  endfunction

  // GF(2^8) product; with a constant operand this folds into an XOR network
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] acc;
    logic [7:0] term;
    acc  = '0;
    term = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) acc ^= term;
      term = gf_xtime(term);
    end
    return acc;
  endfunction

  // Address hash of a line, one byte per codeword. Codeword w carries nibble w of the line's
  // coordinates above the constant w + 1, so every byte is nonzero and two lines of a group
  // differ in the hash of at least one codeword.
  typedef logic [NumCodewords-1:0][SymbolWidth-1:0] line_hash_t;

  function automatic line_hash_t addr_hash(input dram_addr_t addr);
    logic [KeyWordWidth-1:0] word;
    line_hash_t              hash;
    word = {addr.rank, addr.bg, addr.bank, addr.row, addr.col};
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      hash[w] = {word[w*KeyNibble+:KeyNibble], (SymbolWidth - KeyNibble)'(w + 1)};
    end
    return hash;
  endfunction

  function automatic read_src_e read_source(input logic maint, input mnt_kind_e kind);
    if (!maint) return SRC_HOST;
    case (kind)
      MNT_SCRUB_PATROL: return SRC_PATROL;
      MNT_SCRUB_DEMAND: return SRC_DEMAND;
      MNT_REBUILD:      return SRC_REBUILD;
      default:          return SRC_PATROL;
    endcase
  endfunction

  function automatic walk_pos_t walk_pos(input dram_addr_t addr);
    walk_pos_t pos;
    pos.rank = addr.rank;
    pos.row  = addr.row;
    pos.col  = addr.col;
    pos.bank = addr.bank;
    pos.bg   = addr.bg;
    return pos;
  endfunction

  // Populated bits of a walk position
  function automatic walk_pos_t walk_used(input pop_cfg_t pop);
    walk_pos_t used;
    used.rank = {pop.two_dimms && pop.two_ranks, pop.two_dimms || pop.two_ranks};
    used.row  = ~({RowWidth{1'b1}} << pop.row_bits);
    used.col  = '1;
    used.bank = ~({BankWidth{1'b1}} << pop.bank_log2);
    used.bg   = ~({BgWidth{1'b1}} << pop.bg_log2);
    return used;
  endfunction

  // Next line in walk order, bank group fastest. Unused bits are set before the add, so the
  // carry runs through them.
  function automatic walk_pos_t walk_next(input walk_pos_t pos, input walk_pos_t used);
    logic [$bits(walk_pos_t)-1:0] value;
    value = ($bits(walk_pos_t))'(pos | ~used) + 1'b1;
    return walk_pos_t'(value & ($bits(walk_pos_t))'(used));
  endfunction

  function automatic logic walk_last(input walk_pos_t pos, input walk_pos_t used);
    return &(pos | ~used);
  endfunction

endpackage
