// Error counting, marks, channel state, scrub, error log and interrupt.
// Decode events of both groups are registered once and then feed the counters,
// the per-device counts, the scrub engines and the error log in parallel. Marks and
// channel states are flops that firmware writes over the register window, and the
// rebuild unit and a stuck alert change channel states too. Window reads are answered
// from a register in the cycle after the request.
`include "sf_assert.svh"

module sf_ras
  import sf_pkg::*;
  import sf_ras_pkg::*;
#(
    parameter int unsigned LogDepth = ErrorLogDepth
) (
    input logic     clk_i,
    input logic     rst_ni,
    input ras_cfg_t ras_cfg_i,
    input pop_cfg_t pop_cfg_i,

    // Decode events and aligner reports of both groups
    input logic       [NumGroups-1:0]                  event_valid_i,
    input dec_event_t [NumGroups-1:0]                  event_i,
    input logic       [NumGroups-1:0][NumChannels-1:0] orphan_i,

    // Alert retries and stuck alerts
    input logic [NumChannels-1:0] alert_retry_i,
    input logic [NumChannels-1:0] alert_stuck_i,

    // Marks and channel state
    output group_marks_t [  NumGroups-1:0] marks_o,
    output chan_state_e  [NumChannels-1:0] chan_state_o,

    // Channel state changes requested by the rebuild unit
    input logic              rb_set_valid_i,
    input logic        [2:0] rb_set_chan_i,
    input chan_state_e       rb_set_state_i,

    // Scrub steps, forwarded to the scheduler by the rebuild unit
    output logic      [NumGroups-1:0] scrub_req_valid_o,
    output mnt_req_t  [NumGroups-1:0] scrub_req_o,
    input  logic      [NumGroups-1:0] scrub_req_ready_i,
    input  logic      [NumGroups-1:0] scrub_done_valid_i,
    input  mnt_done_t [NumGroups-1:0] scrub_done_i,

    // End of a rebuild, completed or stopped
    input rebuild_end_t rebuild_end_i,

    // Register window
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic irq_o
);

  // Window word addresses
  localparam logic [9:0] WordChanState = 10'h000;
  localparam logic [9:0] WordChanCmd = 10'h001;
  localparam logic [9:0] WordPatrolCmd = 10'h002;
  localparam logic [9:0] WordPatrolStatus = 10'h003;
  localparam logic [9:0] WordIrqStatus = 10'h004;
  localparam logic [9:0] WordIrqEnable = 10'h005;
  localparam logic [9:0] WordLogStatus = 10'h008;
  localparam logic [9:0] WordLogPop = 10'h009;
  localparam logic [9:0] WordLogAddr = 10'h00a;
  localparam logic [9:0] WordLogInfo = 10'h00b;
  localparam logic [9:0] WordChanCe = 10'h010;
  localparam logic [9:0] WordChanUe = 10'h018;
  localparam logic [9:0] WordLineCe = 10'h020;
  localparam logic [9:0] WordLineUe = 10'h021;
  localparam logic [9:0] WordMismatch = 10'h022;
  localparam logic [9:0] WordOrphan = 10'h023;
  localparam logic [9:0] WordPatrolSteps = 10'h024;
  localparam logic [9:0] WordPatrolMismatch = 10'h025;
  localparam logic [9:0] WordDemandQueued = 10'h026;
  localparam logic [9:0] WordDemandDropped = 10'h027;
  localparam logic [9:0] WordScrubWrites = 10'h028;
  localparam logic [9:0] WordMark = 10'h040;
  localparam logic [9:0] WordDevCe = 10'h080;

  localparam int unsigned NumDevs = NumGroups * DevsPerGroup;
  localparam int unsigned DevSets = NumDevs / NumDevices;

  // Input stage
  logic         [  NumGroups-1:0]                  event_valid_q;
  dec_event_t   [  NumGroups-1:0]                  event_q;
  logic         [  NumGroups-1:0][NumChannels-1:0] orphan_q;
  logic         [NumChannels-1:0]                  alert_retry_q;
  logic         [NumChannels-1:0]                  alert_stuck_q;
  rebuild_end_t                                    rebuild_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
      event_q       <= '0;
      orphan_q      <= '0;
      alert_retry_q <= '0;
      alert_stuck_q <= '0;
      rebuild_end_q <= '0;
    end else begin
      event_valid_q <= event_valid_i;
      event_q       <= event_i;
      orphan_q      <= orphan_i;
      alert_retry_q <= alert_retry_i;
      alert_stuck_q <= alert_stuck_i;
      rebuild_end_q <= rebuild_end_i;
    end
  end

  // Per-channel view of each event
  mark_t       [NumMarkSets-1:0][              1:0] mark_q;
  chan_state_e [NumChannels-1:0]                    state_q;
  logic        [  NumGroups-1:0][  NumChannels-1:0] dev_marked;
  logic        [  NumGroups-1:0][  NumChannels-1:0] dev_hit;
  logic        [  NumGroups-1:0][  NumChannels-1:0] unmarked_corr;
  logic        [  NumGroups-1:0][  NumChannels-1:0] chan_note;
  logic        [  NumGroups-1:0]                    noteworthy;

  // Counters
  logic        [NumChannels-1:0][   CountWidth-1:0] chan_ce;
  logic        [NumChannels-1:0][   CountWidth-1:0] chan_ue;
  logic        [ CountWidth-1:0]                    line_ce;
  logic        [ CountWidth-1:0]                    line_ue;
  logic        [ CountWidth-1:0]                    mismatch;
  logic        [ CountWidth-1:0]                    orphans;
  logic        [    NumDevs-1:0][DevCountWidth-1:0] dev_count;

  sf_ras_count u_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .event_valid_i  (event_valid_q),
      .event_i        (event_q),
      .orphan_i       (orphan_q),
      .noteworthy_i   (noteworthy),
      .unmarked_corr_i(unmarked_corr),
      .chan_ce_o      (chan_ce),
      .chan_ue_o      (chan_ue),
      .line_ce_o      (line_ce),
      .line_ue_o      (line_ue),
      .mismatch_o     (mismatch),
      .orphan_o       (orphans)
  );

  for (genvar g = 0; g < NumGroups; g++) begin : g_dev
    sf_ras_dev u_dev (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .hit_i  (dev_hit[g]),
        .rank_i (event_q[g].addr.rank),
        .dev_i  (event_q[g].corr_dev),
        .count_o(dev_count[g*DevsPerGroup+:DevsPerGroup])
    );
  end

  // Window decode
  logic [9:0] word;
  logic       reg_write;
  logic       reg_read;

  logic [9:0] mark_index;

  assign word       = reg_req_i.addr[RegAddrWidth-1:2];
  assign reg_write  = reg_req_i.valid && reg_req_i.write;
  assign reg_read   = reg_req_i.valid && !reg_req_i.write;
  assign mark_index = word - WordMark;

  // Channel states, set by the instance after the channel buckets
  logic        [NumChannels-1:0] entering_isolated;
  logic        [NumChannels-1:0] chan_over;
  logic        [NumChannels-1:0] kill_mask;
  logic        [NumChannels-1:0] second_mask;
  logic                          chan_cmd;
  chan_state_e                   chan_cmd_state;

  // Firmware may only kill a channel or return it to HEALTHY
  assign chan_cmd_state = chan_state_e'(reg_req_i.wdata[5:4]);
  assign chan_cmd = reg_write && word == WordChanCmd
                 && (chan_cmd_state == CH_KILLED || chan_cmd_state == CH_HEALTHY);

  assign chan_state_o = state_q;

  // Device leak sweep: every leak interval, one pass over the 40 buckets of each bank
  logic [              15:0] leak_timer_q;
  logic                      sweep_q;
  logic [BucketIdxWidth-1:0] sweep_index_q;
  logic                      leak_tick;

  assign leak_tick = ras_cfg_i.dev_leak_interval != '0 && leak_timer_q >= ras_cfg_i.dev_leak_interval - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_timer_q  <= '0;
      sweep_q       <= 1'b0;
      sweep_index_q <= '0;
    end else begin
      leak_timer_q <= (leak_tick || ras_cfg_i.dev_leak_interval == '0) ? '0 : leak_timer_q + 1'b1;
      if (sweep_q) begin
        sweep_q       <= sweep_index_q != BucketIdxWidth'(BucketsPerChan - 1);
        sweep_index_q <= sweep_index_q + 1'b1;
      end else if (leak_tick) begin
        sweep_q       <= 1'b1;
        sweep_index_q <= '0;
      end
    end
  end

  // Device buckets. A correction of a device that is already marked is
  // expected, so it charges nothing; a suspect channel that names a single
  // device charges that device rather than the channel.
  logic [NumGroups-1:0][NumChannels-1:0]      dev_over;
  logic [NumGroups-1:0][  RankWidth-1:0]      dev_over_rank;
  logic [NumGroups-1:0][NumChannels-1:0][3:0] dev_over_dev;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        dev_marked[g][c] = 1'b0;
        for (int unsigned r = 0; r < MaxRanks; r++) begin
          if (event_q[g].addr.rank == RankWidth'(r)) begin
            for (int unsigned m = 0; m < 2; m++) begin
              dev_marked[g][c] |= mark_q[(g*MaxRanks+r)*NumChannels+c][m].valid
                               && mark_q[(g*MaxRanks+r)*NumChannels+c][m].dev == event_q[g].corr_dev[c];
            end
          end
        end
        unmarked_corr[g][c] = event_q[g].chan_result[c] == CH_OK_CORR
                           && (event_q[g].multi_dev[c] || !dev_marked[g][c]);
        chan_note[g][c] = unmarked_corr[g][c]
                       || ((event_q[g].chan_result[c] == CH_ERASED || event_q[g].chan_result[c] == CH_MISSING)
                           && state_q[c] == CH_HEALTHY);
        dev_hit[g][c] = event_valid_q[g] && !event_q[g].multi_dev[c] && !dev_marked[g][c]
                     && (event_q[g].chan_result[c] == CH_OK_CORR || event_q[g].suspect[c])
                     && event_q[g].corr_dev[c] < 4'(NumDevices);
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      noteworthy[g] = event_q[g].ue || event_q[g].unblamed || chan_note[g] != '0;
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_bucket
    sf_ras_bucket u_bucket (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .hit_i       (dev_hit[g]),
        .rank_i      (event_q[g].addr.rank),
        .dev_i       (event_q[g].corr_dev),
        .threshold_i (ras_cfg_i.dev_threshold),
        .leak_i      (sweep_q),
        .leak_index_i(sweep_index_q),
        .over_o      (dev_over[g]),
        .over_rank_o (dev_over_rank[g]),
        .over_dev_o  (dev_over_dev[g])
    );
  end

  // Channel buckets: suspect lines, missing data,
  // alert retries and device overflows with both marks taken
  logic [  NumGroups-1:0][ NumChannels-1:0] dev_full;
  logic [  NumGroups-1:0][ NumChannels-1:0] dev_instead;
  logic [  NumGroups-1:0][ NumChannels-1:0] chan_hit;
  logic [NumChannels-1:0][ChanIncWidth-1:0] chan_inc;

  // A rebuilt suspect channel that names one unmarked device charges that device
  // instead of the channel, so a second failing device behind one mark takes the
  // second mark rather than killing the channel.
  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        dev_instead[g][c] = dev_hit[g][c] && event_q[g].suspect[c] && event_q[g].rebuilt[c];
        chan_hit[g][c] = event_valid_q[g]
                      && ((event_q[g].suspect[c] && !dev_instead[g][c])
                          || event_q[g].chan_result[c] == CH_MISSING);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      chan_inc[c] = ChanIncWidth'(alert_retry_q[c]);
      for (int unsigned g = 0; g < NumGroups; g++) begin
        chan_inc[c] += ChanIncWidth'(chan_hit[g][c]);
        chan_inc[c] += ChanIncWidth'(dev_full[g][c]);
      end
    end
  end

  sf_ras_chan u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inc_i          (chan_inc),
      .threshold_i    (ras_cfg_i.chan_threshold),
      .leak_interval_i(ras_cfg_i.chan_leak_interval),
      .over_o         (chan_over)
  );

  sf_ras_state u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .auto_kill_i   (ras_cfg_i.auto_kill_en),
      .over_i        (chan_over),
      .stuck_i       (alert_stuck_q),
      .cmd_valid_i   (chan_cmd),
      .cmd_chan_i    (reg_req_i.wdata[2:0]),
      .cmd_state_i   (chan_cmd_state),
      .rb_set_valid_i(rb_set_valid_i),
      .rb_set_chan_i (rb_set_chan_i),
      .rb_set_state_i(rb_set_state_i),
      .state_o       (state_q),
      .kill_o        (kill_mask),
      .second_o      (second_mask),
      .isolating_o   (entering_isolated)
  );

  // Marks
  mark_t [           1:0] mark_write;
  logic                   mark_taken;
  logic  [EventWidth-1:0] mark_count;
  logic                   mark_group;
  logic  [           2:0] mark_chan;
  logic  [           3:0] mark_dev;
  logic  [ RankWidth-1:0] mark_rank;

  assign mark_write[0] = '{valid: reg_req_i.wdata[4], dev: reg_req_i.wdata[3:0]};
  assign mark_write[1] = '{valid: reg_req_i.wdata[12], dev: reg_req_i.wdata[11:8]};

  sf_ras_mark u_mark (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .auto_mark_i  (ras_cfg_i.auto_mark_en),
      .over_i       (dev_over),
      .over_rank_i  (dev_over_rank),
      .over_dev_i   (dev_over_dev),
      .write_i      (reg_write && word >= WordMark && mark_index < 10'(NumMarkSets)),
      .write_index_i(mark_index[MarkIdxWidth-1:0]),
      .write_marks_i(mark_write),
      .clear_i      (entering_isolated),
      .marks_o      (mark_q),
      .full_o       (dev_full),
      .taken_o      (mark_taken),
      .taken_count_o(mark_count),
      .taken_group_o(mark_group),
      .taken_chan_o (mark_chan),
      .taken_dev_o  (mark_dev),
      .taken_rank_o (mark_rank)
  );

  for (genvar g = 0; g < NumGroups; g++) begin : g_marks_group
    for (genvar r = 0; r < MaxRanks; r++) begin : g_marks_rank
      for (genvar c = 0; c < NumChannels; c++) begin : g_marks_chan
        assign marks_o[g][r][c] = mark_q[(g*MaxRanks+r)*NumChannels+c];
      end
    end
  end

  // Error log entries, in the order group 0, group 1, kills, second channels,
  // marks, alert retry, orphans of group 0 and of group 1, rebuild end
  localparam int unsigned SrcKill = NumGroups;
  localparam int unsigned SrcSecond = NumGroups + 1;
  localparam int unsigned SrcMark = NumGroups + 2;
  localparam int unsigned SrcAlert = NumGroups + 3;
  localparam int unsigned SrcOrphan = NumGroups + 4;
  localparam int unsigned SrcRebuild = SrcOrphan + NumGroups;

  log_entry_t [NumLogSources-1:0]                 log_entry;
  logic       [NumLogSources-1:0]                 log_push;
  logic       [NumLogSources-1:0][EventWidth-1:0] log_events;
  log_entry_t                                     log_head;
  logic       [LogCountWidth-1:0]                 log_count;
  logic       [             15:0]                 log_overflow;
  logic                                           log_dropped;
  logic                                           log_pop;
  logic                                           found;

  function automatic logic [2:0] lowest(input logic [NumChannels-1:0] mask);
    logic [2:0] chan;
    chan = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (mask[c]) begin
        chan = 3'(unsigned'(c));
      end
    end
    return chan;
  endfunction

  function automatic logic [EventWidth-1:0] ones(input logic [NumChannels-1:0] mask);
    logic [EventWidth-1:0] count;
    count = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      count = count + EventWidth'(mask[c]);
    end
    return count;
  endfunction

  always_comb begin
    log_entry  = '0;
    log_push   = '0;
    log_events = '0;
    found      = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      log_push[g]         = event_valid_q[g] && noteworthy[g];
      log_events[g]       = EventWidth'(1);
      log_entry[g].addr   = event_q[g].addr;
      log_entry[g].group  = 1'(g);
      log_entry[g].source = event_q[g].source;
      // An unblamed line is UE as well and is logged as the mismatch
      if (event_q[g].unblamed) begin
        log_entry[g].kind = ERR_MISMATCH;
      end else if (event_q[g].ue) begin
        log_entry[g].kind = ERR_UE;
        log_entry[g].chan = lowest(event_q[g].suspect);
        log_entry[g].dev  = event_q[g].corr_dev[lowest(event_q[g].suspect)];
      end else begin
        // The device is named only when a single one is; otherwise 15
        log_entry[g].kind = ERR_CE;
        log_entry[g].chan = lowest(chan_note[g]);
        log_entry[g].dev = 4'hf;
        found = !event_q[g].multi_dev[lowest(chan_note[g])] &&
            (unmarked_corr[g][lowest(chan_note[g])] || event_q[g].suspect[lowest(chan_note[g])]);
        if (found) begin
          log_entry[g].dev = event_q[g].corr_dev[lowest(chan_note[g])];
        end
      end
    end

    log_push[SrcKill]            = kill_mask != '0;
    log_events[SrcKill]          = ones(kill_mask);
    log_entry[SrcKill].kind      = ERR_CHAN_KILL;
    log_entry[SrcKill].chan      = lowest(kill_mask);

    log_push[SrcSecond]          = second_mask != '0;
    log_events[SrcSecond]        = ones(second_mask);
    log_entry[SrcSecond].kind    = ERR_ALERT;
    log_entry[SrcSecond].chan    = lowest(second_mask);

    log_push[SrcMark]            = mark_taken;
    log_events[SrcMark]          = mark_count;
    log_entry[SrcMark].kind      = ERR_MARK;
    log_entry[SrcMark].group     = mark_group;
    log_entry[SrcMark].chan      = mark_chan;
    log_entry[SrcMark].dev       = mark_dev;
    log_entry[SrcMark].addr.rank = mark_rank;

    log_push[SrcAlert]           = alert_retry_q != '0;
    log_events[SrcAlert]         = EventWidth'(1);
    log_entry[SrcAlert].kind     = ERR_ALERT;
    log_entry[SrcAlert].chan     = lowest(alert_retry_q);

    for (int unsigned g = 0; g < NumGroups; g++) begin
      log_push[SrcOrphan+g]        = orphan_q[g] != '0;
      log_events[SrcOrphan+g]      = EventWidth'(1);
      log_entry[SrcOrphan+g].kind  = ERR_ORPHAN_DATA;
      log_entry[SrcOrphan+g].group = 1'(g);
      log_entry[SrcOrphan+g].chan  = lowest(orphan_q[g]);
    end

    log_push[SrcRebuild]       = rebuild_end_q.valid;
    log_events[SrcRebuild]     = EventWidth'(1);
    log_entry[SrcRebuild].kind = ERR_REBUILD;
    log_entry[SrcRebuild].chan = rebuild_end_q.chan;
    log_entry[SrcRebuild].dev  = 4'(rebuild_end_q.stopped);
  end

  assign log_pop = reg_write && word == WordLogPop;

  sf_ras_log #(
      .Depth(LogDepth)
  ) u_log (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (log_push),
      .events_i  (log_events),
      .entry_i   (log_entry),
      .pop_i     (log_pop),
      .head_o    (log_head),
      .count_o   (log_count),
      .overflow_o(log_overflow),
      .dropped_o (log_dropped)
  );

  // Interrupts
  irq_causes_t                    irq_set;
  logic        [NumIrqCauses-1:0] irq_set_bits;
  logic [NumIrqCauses-1:0] irq_status_q, irq_status_d;
  logic [NumIrqCauses-1:0] irq_enable_q, irq_enable_d;

  always_comb begin
    irq_set = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (event_valid_q[g]) begin
        irq_set.ue |= event_q[g].ue;
        irq_set.ce |= !event_q[g].ue && noteworthy[g];
        irq_set.unblamed |= event_q[g].unblamed;
      end
    end
    irq_set.chan_kill    = kill_mask != '0;
    irq_set.log_overflow = log_dropped;
    irq_set.alert        = alert_retry_q != '0;
    irq_set.orphan       = orphan_q != '0;
    irq_set.mark         = mark_taken;
    irq_set.second_chan  = second_mask != '0;
    irq_set.rebuild      = rebuild_end_q.valid;

    irq_status_d         = irq_status_q;
    irq_enable_d         = irq_enable_q;
    if (reg_write && word == WordIrqStatus) begin
      irq_status_d = irq_status_q & ~reg_req_i.wdata[NumIrqCauses-1:0];
    end
    if (reg_write && word == WordIrqEnable) begin
      irq_enable_d = reg_req_i.wdata[NumIrqCauses-1:0];
    end
    irq_status_d = irq_status_d | irq_set_bits;
  end

  assign irq_set_bits = irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Scrub
  logic                         pass_start;
  logic                         pass_busy;
  logic                         pass_done;
  logic       [NumChannels-1:0] in_service;
  logic       [  NumGroups-1:0] demand_ask;
  dram_addr_t [  NumGroups-1:0] demand_addr;
  logic       [  NumGroups-1:0] patrol_fail;
  logic       [ CountWidth-1:0] patrol_steps;
  logic       [ CountWidth-1:0] patrol_mismatch;
  logic       [ CountWidth-1:0] demand_queued;
  logic       [ CountWidth-1:0] demand_dropped;
  logic       [ CountWidth-1:0] scrub_writes;

  assign pass_start = reg_write && word == WordPatrolCmd && reg_req_i.wdata[0];

  // Only host reads that repaired a channel in service ask for a demand scrub
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      in_service[c] = state_q[c] == CH_HEALTHY || state_q[c] == CH_REBUILDING;
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      demand_addr[g] = event_q[g].addr;
      demand_ask[g]  = event_valid_q[g] && event_q[g].source == SRC_HOST && !event_q[g].ue
                    && ((unmarked_corr[g] | (event_q[g].suspect & event_q[g].rebuilt)) & in_service) != '0;
      patrol_fail[g] = event_valid_q[g] && event_q[g].source == SRC_PATROL
                    && (event_q[g].mismatch || event_q[g].suspect != '0);
    end
  end

  sf_ras_scrub u_scrub (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pop_cfg_i         (pop_cfg_i),
      .patrol_en_i       (ras_cfg_i.patrol_en),
      .interval_i        (ras_cfg_i.patrol_interval),
      .demand_en_i       (ras_cfg_i.demand_en),
      .demand_cap_i      (ras_cfg_i.demand_cap),
      .pass_start_i      (pass_start),
      .demand_ask_i      (demand_ask),
      .demand_addr_i     (demand_addr),
      .patrol_fail_i     (patrol_fail),
      .scrub_req_valid_o (scrub_req_valid_o),
      .scrub_req_o       (scrub_req_o),
      .scrub_req_ready_i (scrub_req_ready_i),
      .scrub_done_valid_i(scrub_done_valid_i),
      .scrub_done_i      (scrub_done_i),
      .pass_busy_o       (pass_busy),
      .pass_done_o       (pass_done),
      .patrol_steps_o    (patrol_steps),
      .patrol_mismatch_o (patrol_mismatch),
      .demand_queued_o   (demand_queued),
      .demand_dropped_o  (demand_dropped),
      .scrub_writes_o    (scrub_writes)
  );

  // Device count reads take two steps: the request cycle selects the ten counts of one
  // (group, rank, channel) into a register, and the cycle after picks the device. Together
  // they replace a 400-way multiplexer that would not fit one cycle.
  logic [   DevSets-1:0]                    dev_set_hit;
  logic [NumDevices-1:0][DevCountWidth-1:0] dev_set_d;
  logic [           3:0]                    dev_offset_d;
  logic                                     dev_read_q;
  logic [NumDevices-1:0][DevCountWidth-1:0] dev_set_q;
  logic [           3:0]                    dev_offset_q;

  always_comb begin
    dev_set_d    = '0;
    dev_offset_d = '0;
    for (int unsigned s = 0; s < DevSets; s++) begin
      dev_set_hit[s] = word >= WordDevCe + 10'(s * NumDevices)
                    && word < WordDevCe + 10'((s + 1) * NumDevices);
      if (dev_set_hit[s]) begin
        dev_set_d |= dev_count[s*NumDevices+:NumDevices];
        dev_offset_d |= 4'(word - WordDevCe - 10'(s * NumDevices));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dev_read_q   <= 1'b0;
      dev_set_q    <= '0;
      dev_offset_q <= '0;
    end else begin
      dev_read_q <= reg_read && dev_set_hit != '0;
      if (reg_read) begin
        dev_set_q    <= dev_set_d;
        dev_offset_q <= dev_offset_d;
      end
    end
  end

  // Window reads
  logic     [31:0] rdata_d;
  logic            error_d;
  reg_rsp_t        rsp_q;

  always_comb begin
    rdata_d = '0;
    error_d = 1'b0;
    case (word)
      WordChanState: begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          rdata_d[2*c+:2] = state_q[c];
        end
      end
      WordChanCmd, WordLogPop, WordPatrolCmd: ;
      WordPatrolStatus: rdata_d[1:0] = {pass_done, pass_busy};
      WordIrqStatus: rdata_d[NumIrqCauses-1:0] = irq_status_q;
      WordIrqEnable: rdata_d[NumIrqCauses-1:0] = irq_enable_q;
      WordLogStatus: rdata_d = {log_overflow, 10'd0, log_count};
      WordLogAddr:   rdata_d = log_count != '0 ? 32'(log_head.addr) : '0;
      WordLogInfo: begin
        if (log_count != '0) begin
          rdata_d = {1'b1, 17'd0, log_head.source, 1'b0, log_head.kind, log_head.dev, log_head.chan,
                     log_head.group};
        end
      end
      WordLineCe:    rdata_d = line_ce;
      WordLineUe:    rdata_d = line_ue;
      WordMismatch:  rdata_d = mismatch;
      WordOrphan:    rdata_d = orphans;
      WordPatrolSteps:    rdata_d = patrol_steps;
      WordPatrolMismatch: rdata_d = patrol_mismatch;
      WordDemandQueued:   rdata_d = demand_queued;
      WordDemandDropped:  rdata_d = demand_dropped;
      WordScrubWrites:    rdata_d = scrub_writes;
      default: begin
        if (word >= WordChanCe && word < WordChanCe + 10'(NumChannels)) begin
          rdata_d = chan_ce[word[2:0]];
        end else if (word >= WordChanUe && word < WordChanUe + 10'(NumChannels)) begin
          rdata_d = chan_ue[word[2:0]];
        end else if (word >= WordMark && mark_index < 10'(NumMarkSets)) begin
          rdata_d = {
            19'd0,
            mark_q[mark_index[5:0]][1].valid,
            mark_q[mark_index[5:0]][1].dev,
            3'd0,
            mark_q[mark_index[5:0]][0].valid,
            mark_q[mark_index[5:0]][0].dev
          };
        end else if (dev_set_hit == '0) begin
          error_d = 1'b1;
        end
      end
    endcase
    if (!reg_read) begin
      rdata_d = '0;
    end
    if (!reg_req_i.valid) begin
      error_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '{error: error_d, rdata: rdata_d};
    end
  end

  always_comb begin
    reg_rsp_o = rsp_q;
    if (dev_read_q) begin
      reg_rsp_o.rdata = {16'd0, dev_set_q[dev_offset_q]};
    end
  end

  // Assertions
  `SF_ASSERT_KNOWN(RspKnown, rsp_q, clk_i, rst_ni)
  `SF_COVER(BothGroupsLog, log_push[1:0] == 2'b11, clk_i, rst_ni)
  `SF_ASSERT(DevSetOneHot, $onehot0(dev_set_hit), clk_i, rst_ni)
  `SF_ASSERT(DevOffsetInRange, dev_read_q |-> dev_offset_q < 4'(NumDevices), clk_i, rst_ni)
  `SF_COVER(DemandAsked, demand_ask != '0, clk_i, rst_ni)
  `SF_COVER(RebuildEnd, rebuild_end_q.valid, clk_i, rst_ni)
  `SF_COVER(SuspectNamesDevice, dev_instead != '0, clk_i, rst_ni)

  // A rebuilt suspect channel naming one unmarked device charges that device only
  for (genvar g = 0; g < NumGroups; g++) begin : g_assert_group
    for (genvar c = 0; c < NumChannels; c++) begin : g_assert_chan
      logic named_suspect;

      assign named_suspect = event_valid_q[g] && event_q[g].suspect[c] && event_q[g].rebuilt[c]
                          && !event_q[g].multi_dev[c] && event_q[g].corr_dev[c] < 4'(NumDevices)
                          && !dev_marked[g][c];

      `SF_ASSERT(NamedSuspectChargesDevice, named_suspect |-> dev_hit[g][c], clk_i, rst_ni)
      `SF_ASSERT(NamedSuspectSparesChannel, named_suspect |-> !chan_hit[g][c], clk_i, rst_ni)
    end
  end

endmodule
