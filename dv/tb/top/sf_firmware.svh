// Firmware sequences over APB: population, map, timing, init list, enable and RAS controls

typedef class sf_tb_env;

class sf_firmware;
  sf_apb_driver apb;
  sf_tb_env     env;

  // Settings that tests change before boot
  int hot_threshold  = 512;
  int wm_high        = 48;
  int wm_low         = 16;
  int min_batch      = 8;
  int age_cap        = 512;
  int page_policy    = 2;
  int pd_idle        = 0;
  int sr_ranks       = 0;
  int slot_floor[4]  = '{16, 16, 16, 16};
  int slot_cap[4]    = '{80, 80, 80, 80};
  int rd_lat_max     = 24;
  int alert_window   = 24;
  int ca_window      = 12;
  int retry_limit    = 4;
  int dev_threshold  = 16;
  int dev_leak       = 4096;
  int chan_threshold = 64;
  int chan_leak      = 4096;
  bit auto_mark;
  bit auto_kill;
  bit patrol;
  bit demand;
  int demand_cap     = 16;
  int patrol_interval = 4096;

  // Mode registers the init list writes, and the one it reads back
  bit [7:0] mr_addr[3] = '{8'd0, 8'd8, 8'd13};
  bit [7:0] mr_data[3] = '{8'h08, 8'h0a, 8'h21};
  int       mrr_index  = 2;

  bit [31:0] ctrl;
  int        accesses;
  int        replay_depth;

  function new(sf_apb_driver apb, sf_tb_env env, int replay_depth);
    this.apb          = apb;
    this.env          = env;
    this.replay_depth = replay_depth;
    fit_window();
  endfunction

  // A reduced replay buffer takes a shorter window than the default, because the buffer must
  // hold alert_window + 2 commands. Boot applies it again to a window a test set since.
  function void fit_window();
    if (alert_window + 2 > replay_depth) alert_window = replay_depth - 2;
  endfunction

  task write(int unsigned addr, bit [31:0] data);
    bit [31:0] rdata;
    bit        slverr;
    apb.access(1, 16'(addr), data, rdata, slverr);
    accesses++;
    if (slverr) sf_tb_report::error($sformatf("APB write to %04h got PSLVERR", addr));
  endtask

  task read(int unsigned addr, output bit [31:0] data);
    bit slverr;
    apb.access(0, 16'(addr), 32'h0, data, slverr);
    accesses++;
    if (slverr) sf_tb_report::error($sformatf("APB read of %04h got PSLVERR", addr));
  endtask

  task check(int unsigned addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask))
      sf_tb_report::error($sformatf("%s: register %04h reads %08h, expected %08h (mask %08h)", what, addr,
                                    data, expected, mask));
  endtask

  // Polls until (register & mask) == value
  task poll(int unsigned addr, bit [31:0] mask, bit [31:0] value, int limit, string what);
    bit [31:0] data;
    for (int i = 0; i < limit; i++) begin
      read(addr, data);
      if ((data & mask) == value) return;
    end
    sf_tb_report::error($sformatf("%s: register %04h still %08h after %0d reads", what, addr, data, limit));
  endtask

  static function bit [31:0] field(int value, int lsb);
    return 32'(value) << lsb;
  endfunction

  static function int timing_value(timing_cfg_t t, int index);
    case (index)
      0: return int'(t.rcd);
      1: return int'(t.rp);
      2: return int'(t.ras);
      3: return int'(t.rc);
      4: return int'(t.rrd_s);
      5: return int'(t.rrd_l);
      6: return int'(t.faw);
      7: return int'(t.ccd_s);
      8: return int'(t.ccd_l);
      9: return int'(t.ccd_l_wr);
      10: return int'(t.wtr_s);
      11: return int'(t.wtr_l);
      12: return int'(t.rtw);
      13: return int'(t.rtr);
      14: return int'(t.wr);
      15: return int'(t.rtp);
      16: return int'(t.ppd);
      17: return int'(t.refsbrd);
      18: return int'(t.xp);
      19: return int'(t.cpded);
      20: return int'(t.mrd);
      21: return int'(t.mrw);
      22: return int'(t.mrr);
      23: return int'(t.rfc1);
      24: return int'(t.rfcsb);
      25: return int'(t.rfm);
      26: return int'(t.rfmsb);
      27: return int'(t.xs);
      default: return int'(t.refi);
    endcase
  endfunction

  // Everything ahead of the init list
  task program_core();
    pop_cfg_t  pop;
    map_cfg_t  map;
    bit [31:0] word;
    bit [5:0]  selects[$];

    check(SF_REG_ID, 32'h5F52_0100, '1, "block ID");

    pop = env.map.pop;
    write(SF_REG_POP, field(pop.two_dimms, SF_REG_POP_TWO_DIMMS_LSB) | field(pop.two_ranks, SF_REG_POP_TWO_RANKS_LSB) |
                      field(pop.bg_log2, SF_REG_POP_BG_LOG2_LSB) | field(pop.bank_log2, SF_REG_POP_BANK_LOG2_LSB) |
                      field(pop.row_bits, SF_REG_POP_ROW_BITS_LSB));

    // Selects in register order: group, rank, bank group, bank, row, column
    map = env.map.map;
    selects.push_back(map.group_sel);
    for (int i = 0; i < RankWidth; i++) selects.push_back(map.rank_sel[i]);
    for (int i = 0; i < BgWidth; i++) selects.push_back(map.bg_sel[i]);
    for (int i = 0; i < BankWidth; i++) selects.push_back(map.bank_sel[i]);
    for (int i = 0; i < RowWidth; i++) selects.push_back(map.row_sel[i]);
    for (int i = 0; i < ColWidth; i++) selects.push_back(map.col_sel[i]);
    for (int w = 0; w < (selects.size() + 3) / 4; w++) begin
      word = 0;
      for (int s = 0; s < 4; s++) if (4 * w + s < selects.size()) word |= field(selects[4 * w + s], 8 * s);
      write(SF_REG_MAP_SEL0 + 4 * w, word);
    end
    write(SF_REG_MAP_BG_XOR0, map.bg_xor[0]);
    write(SF_REG_MAP_BG_XOR1, map.bg_xor[1]);
    write(SF_REG_MAP_BG_XOR2, map.bg_xor[2]);
    write(SF_REG_MAP_BANK_XOR0, map.bank_xor[0]);
    write(SF_REG_MAP_BANK_XOR1, map.bank_xor[1]);

    set_timing(env.tm.to_regs());

    write(SF_REG_REF_CTRL, field(env.dcfg.same_bank, SF_REG_REF_CTRL_SAME_BANK_LSB) |
                           field(env.dcfg.postpone_max, SF_REG_REF_CTRL_POSTPONE_MAX_LSB) |
                           field(env.dcfg.pullin_max, SF_REG_REF_CTRL_PULLIN_MAX_LSB));
    write(SF_REG_RAA, field(env.dcfg.raa_imt, SF_REG_RAA_IMT_LSB) | field(env.dcfg.raa_mmt, SF_REG_RAA_MMT_LSB));
    write(SF_REG_RAA_DEC, env.dcfg.raa_ref_dec);
    write(SF_REG_HOT_ROW, hot_threshold);
    write(SF_REG_REF_WINDOW, env.dcfg.window_refs);

    write(SF_REG_SCHED_WM, field(wm_high, SF_REG_SCHED_WM_HIGH_LSB) | field(wm_low, SF_REG_SCHED_WM_LOW_LSB) |
                           field(min_batch, SF_REG_SCHED_WM_MIN_BATCH_LSB));
    write(SF_REG_SCHED_CTRL, field(age_cap, SF_REG_SCHED_CTRL_AGE_CAP_LSB) |
                             field(page_policy, SF_REG_SCHED_CTRL_PAGE_POLICY_LSB));
    write(SF_REG_SCHED_PD, pd_idle);
    write(SF_REG_SCHED_SR, sr_ranks);
    write(SF_REG_HOST_FLOOR, field(slot_floor[0], 0) | field(slot_floor[1], 8) | field(slot_floor[2], 16) |
                             field(slot_floor[3], 24));
    write(SF_REG_HOST_CAP, field(slot_cap[0], 0) | field(slot_cap[1], 8) | field(slot_cap[2], 16) | field(slot_cap[3], 24));

    fit_window();
    write(SF_REG_PHY_LAT, field(env.dcfg.wrdata_lat, SF_REG_PHY_LAT_WRDATA_LAT_LSB) |
                          field(rd_lat_max, SF_REG_PHY_LAT_RD_LAT_MAX_LSB) |
                          field(alert_window, SF_REG_PHY_LAT_ALERT_WINDOW_LSB) |
                          field(retry_limit, SF_REG_PHY_LAT_RETRY_LIMIT_LSB));
    write(SF_REG_PHY_CA, ca_window);

    write(SF_REG_RAS_DEV, field(dev_threshold, 0) | field(dev_leak, 16));
    write(SF_REG_RAS_CHAN, field(chan_threshold, 0) | field(chan_leak, 16));
    write(SF_REG_RAS_CTRL, field(auto_mark, SF_REG_RAS_CTRL_AUTO_MARK_LSB) |
                           field(auto_kill, SF_REG_RAS_CTRL_AUTO_KILL_LSB) |
                           field(patrol, SF_REG_RAS_CTRL_PATROL_LSB) | field(demand, SF_REG_RAS_CTRL_DEMAND_LSB) |
                           field(demand_cap, SF_REG_RAS_CTRL_DEMAND_CAP_LSB));
    write(SF_REG_RAS_PATROL, patrol_interval);
  endtask

  // Shadow set, commit, then the active set must read back the same
  task set_timing(timing_cfg_t t);
    for (int i = 0; i < SF_TIMING_COUNT; i++) write(SF_REG_SHADOW_RCD + 4 * i, timing_value(t, i));
    write(SF_REG_CTRL, ctrl | field(1, SF_REG_CTRL_COMMIT_LSB));
    poll(SF_REG_STATUS, field(1, SF_REG_STATUS_COMMIT_PENDING_LSB), 0, 2000, "timing commit");
    for (int i = 0; i < SF_TIMING_COUNT; i++) begin
      string what;
      what = {"active timing ", sf_timing_name(i)};
      check(SF_REG_TIMING_RCD + 4 * i, timing_value(t, i), '1, what);
    end
  endtask

  static function bit [63:0] init_entry(int opcode, int rank, bit [7:0] mr_address, bit [7:0] mr_value,
                                        int wait_cycles);
    bit [63:0] entry;
    entry        = '0;
    entry[4:0]   = 5'(opcode);
    entry[9:5]   = 5'h1f;
    entry[11:10] = 2'b11;
    entry[15:12] = 4'(1 << rank);
    entry[28:21] = mr_address;
    entry[36:29] = mr_value;
    entry[63:48] = 16'(wait_cycles);
    return entry;
  endfunction

  // A wait long enough for whatever the DIMMs were doing before a reset, then per rank
  // a PREab, the MRWs and one MRR, spaced by the programmed timing
  function void init_list(ref bit [63:0] entries[$]);
    timing_cfg_t t;
    int          settle;
    t = env.tm.to_regs();
    settle = int'(t.rfc1);
    if (int'(t.xs) > settle) settle = int'(t.xs);
    if (int'(t.wr) > settle) settle = int'(t.wr);
    entries.delete();
    entries.push_back(init_entry(0, 0, 0, 0, settle));
    for (int r = 0; r < env.map.ranks(); r++) begin
      entries.push_back(init_entry(4, r, 0, 0, int'(t.rp) + 1));
      foreach (mr_addr[i]) entries.push_back(init_entry(16 + 4, r, mr_addr[i], mr_data[i], int'(t.mrw) + 1));
      entries.push_back(init_entry(16 + 3, r, mr_addr[mrr_index], 0,
                                   int'(t.mrd) + int'(t.mrr) + rd_lat_max + 4));
    end
  endfunction

  task run_init();
    bit [63:0] entries[$];
    bit [31:0] data;
    bit [7:0]  expected;
    init_list(entries);
    foreach (entries[i]) begin
      write(SF_REG_INIT_BASE + 8 * i, entries[i][31:0]);
      write(SF_REG_INIT_BASE + 8 * i + 4, entries[i][63:32]);
    end
    write(SF_REG_INIT_LEN, entries.size());
    write(SF_REG_CTRL, ctrl | field(1, SF_REG_CTRL_INIT_START_LSB));
    poll(SF_REG_STATUS, field(1, SF_REG_STATUS_INIT_DONE_LSB) | field(1, SF_REG_STATUS_INIT_BUSY_LSB),
         field(1, SF_REG_STATUS_INIT_DONE_LSB), 5000, "init list");
    env.rejoin_channels();

    // MRR results of every group and channel
    expected = mr_data[mrr_index];
    for (int g = 0; g < 2; g++) begin
      read(g ? SF_REG_MRR_G1_LO : SF_REG_MRR_G0_LO, data);
      for (int c = 0; c < 4; c++)
        if (data[8 * c +: 8] != expected)
          sf_tb_report::error($sformatf("MRR result of group %0d channel %0d is %02h, expected %02h", g, c,
                                        data[8 * c +: 8], expected));
      read(g ? SF_REG_MRR_G1_HI : SF_REG_MRR_G0_HI, data);
      if (data[7:0] != expected)
        sf_tb_report::error($sformatf("MRR result of group %0d channel 4 is %02h, expected %02h", g, data[7:0],
                                      expected));
    end
  endtask

  task enable();
    ctrl = field(1, SF_REG_CTRL_ENABLE_LSB);
    env.enabled = 1;
    write(SF_REG_CTRL, ctrl);
  endtask

  task boot();
    ctrl = 0;
    program_core();
    run_init();
    enable();
  endtask

  task wait_idle(int limit = 20000);
    longint start;
    start = env.now();
    poll(SF_REG_STATUS, field(3, SF_REG_STATUS_GROUP_IDLE_LSB), field(3, SF_REG_STATUS_GROUP_IDLE_LSB), limit,
         "groups idle");
    env.last_idle = start;
  endtask

  task set_channel_state(int chan, int state);
    write(SF_REG_CHAN_CMD, field(chan, SF_REG_CHAN_CMD_CHAN_LSB) | field(state, SF_REG_CHAN_CMD_STATE_LSB));
  endtask

  // Rebuild of a killed channel: the boot init list again, which the player sends to that
  // channel alone, then the start
  task start_rebuild(int chan, int share);
    bit [63:0] entries[$];
    init_list(entries);
    foreach (entries[i]) begin
      write(SF_REG_INIT_BASE + 8 * i, entries[i][31:0]);
      write(SF_REG_INIT_BASE + 8 * i + 4, entries[i][63:32]);
    end
    write(SF_REG_INIT_LEN, entries.size());
    write(SF_REG_REBUILD_CTRL, field(chan, SF_REG_REBUILD_CTRL_CHAN_LSB) | field(share, SF_REG_REBUILD_CTRL_SHARE_LSB));
    write(SF_REG_CTRL, ctrl | field(1, SF_REG_CTRL_REBUILD_START_LSB));
  endtask

  task read_walk(output bit [31:0] pos[2]);
    read(SF_REG_WALK_POS0, pos[0]);
    read(SF_REG_WALK_POS1, pos[1]);
  endtask

  // RAS policy from the settings above, for a change after boot
  task set_ras_ctrl();
    write(SF_REG_RAS_CTRL, field(auto_mark, SF_REG_RAS_CTRL_AUTO_MARK_LSB) |
                           field(auto_kill, SF_REG_RAS_CTRL_AUTO_KILL_LSB) |
                           field(patrol, SF_REG_RAS_CTRL_PATROL_LSB) | field(demand, SF_REG_RAS_CTRL_DEMAND_LSB) |
                           field(demand_cap, SF_REG_RAS_CTRL_DEMAND_CAP_LSB));
  endtask

  task patrol_start();
    write(SF_REG_PATROL_CMD, field(1, SF_REG_PATROL_CMD_START_LSB));
  endtask

  // Head of the error log, popped when valid
  task log_pop(output bit valid, output bit [31:0] info, output bit [31:0] addr);
    read(SF_REG_LOG_INFO, info);
    valid = info[31];
    addr  = '0;
    if (!valid) return;
    read(SF_REG_LOG_ADDR, addr);
    write(SF_REG_LOG_POP, 1);
  endtask

  task set_marks(int group, int rank, int chan, int count, int dev0, int dev1);
    bit [31:0] value;
    value = 0;
    if (count > 0) value |= field(dev0, 0) | field(1, 4);
    if (count > 1) value |= field(dev1, 8) | field(1, 12);
    write(SF_REG_MARK_BASE + 4 * (group * 20 + rank * 5 + chan), value);
  endtask
endclass
