// Directed bench of the register block, the RAS unit and the init-list player
`timescale 1ps / 1ps

module tb_regs;
  import sf_pkg::*;

  localparam int unsigned MaxVectors = 1024;
  localparam int unsigned Period     = 2500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(Period / 2) clk = ~clk;

  // APB
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0]  pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // Units and their surroundings
  host_cfg_t       host_cfg;
  pop_cfg_t        pop_cfg;
  map_cfg_t        map_cfg;
  timing_cfg_t     timing_cfg;
  sched_cfg_t      sched_cfg;
  refresh_cfg_t    refresh_cfg;
  phy_cfg_t        phy_cfg;
  ras_cfg_t        ras_cfg;
  rebuild_cfg_t    rebuild_cfg;
  rebuild_status_t rebuild_status;

  logic                                   init_rd_en;
  logic [InitAddrWidth-1:0]               init_rd_addr;
  logic [InitEntryWidth-1:0]              init_rd_data;
  reg_req_t                               ras_reg_req;
  reg_rsp_t                               ras_reg_rsp;
  logic                                   quiesce_req;
  logic [NumGroups-1:0]                   quiesce_ack = '0;
  logic                                   join_req;
  logic                                   join_ack;
  logic [NumGroups-1:0]                   inj_valid;
  inj_cmd_t [NumGroups-1:0]               inj_cmd;
  logic [NumGroups-1:0]                   inj_ready = '1;
  logic [NumGroups-1:0]                   rewind = '0;
  logic [NumGroups-1:0][InitAddrWidth+RankWidth-1:0] rewind_pos = '0;
  logic [NumGroups-1:0][InitAddrWidth+RankWidth-1:0] player_pos;
  logic [NumGroups-1:0]                   held = '0;
  logic [NumGroups-1:0][InitRetireLanes-1:0] retire = '0;
  logic [NumGroups-1:0][InitRetireLanes-1:0][InitAddrWidth+RankWidth-1:0] retire_pos = '0;
  logic [NumGroups-1:0]                   mrr_valid = '0;
  logic [NumGroups-1:0][NumChannels-1:0][7:0] mrr_data = '0;
  logic                                   rb_set_valid;
  logic [2:0]                             rb_set_chan;
  chan_state_e                            rb_set_state;
  logic [NumGroups-1:0]                   walk_active;
  walk_pos_t [NumGroups-1:0]              watermark;
  logic [NumGroups-1:0]                   scrub_req_valid;
  mnt_req_t [NumGroups-1:0]               scrub_req;
  logic [NumGroups-1:0]                   scrub_req_ready;
  logic [NumGroups-1:0]                   scrub_done_valid;
  mnt_done_t [NumGroups-1:0]              scrub_done;
  logic [NumGroups-1:0]                   mnt_req_valid;
  mnt_req_t [NumGroups-1:0]               mnt_req;
  logic [NumGroups-1:0]                   event_valid = '0;
  dec_event_t [NumGroups-1:0]             dec_event = '0;
  logic [NumGroups-1:0][NumChannels-1:0]  orphan = '0;
  logic [NumChannels-1:0]                 alert_retry = '0;
  logic [NumChannels-1:0]                 alert_stuck = '0;
  group_marks_t [NumGroups-1:0]           marks;
  chan_state_e [NumChannels-1:0]          chan_state;
  logic                                   irq;

  sf_csr u_csr (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .paddr_i          (paddr),
    .pwdata_i         (pwdata),
    .pstrb_i          (pstrb),
    .pprot_i          (3'b000),
    .prdata_o         (prdata),
    .pready_o         (pready),
    .pslverr_o        (pslverr),
    .host_cfg_o       (host_cfg),
    .pop_cfg_o        (pop_cfg),
    .map_cfg_o        (map_cfg),
    .timing_cfg_o     (timing_cfg),
    .sched_cfg_o      (sched_cfg),
    .refresh_cfg_o    (refresh_cfg),
    .phy_cfg_o        (phy_cfg),
    .ras_cfg_o        (ras_cfg),
    .rebuild_cfg_o    (rebuild_cfg),
    .init_rd_en_i     (init_rd_en),
    .init_rd_addr_i   (init_rd_addr),
    .init_rd_data_o   (init_rd_data),
    .ras_reg_req_o    (ras_reg_req),
    .ras_reg_rsp_i    (ras_reg_rsp),
    .rebuild_status_i (rebuild_status),
    .quiesce_req_o    (quiesce_req),
    .quiesce_ack_i    (quiesce_ack),
    .group_idle_i     (2'b11),
    .join_req_i       (join_req),
    .join_ack_o       (join_ack)
  );

  sf_ras u_ras (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .ras_cfg_i          (ras_cfg),
    .pop_cfg_i          (pop_cfg),
    .event_valid_i      (event_valid),
    .event_i            (dec_event),
    .orphan_i           (orphan),
    .alert_retry_i      (alert_retry),
    .alert_stuck_i      (alert_stuck),
    .marks_o            (marks),
    .chan_state_o       (chan_state),
    .rb_set_valid_i     (rb_set_valid),
    .rb_set_chan_i      (rb_set_chan),
    .rb_set_state_i     (rb_set_state),
    .scrub_req_valid_o  (scrub_req_valid),
    .scrub_req_o        (scrub_req),
    .scrub_req_ready_i  (scrub_req_ready),
    .scrub_done_valid_i (scrub_done_valid),
    .scrub_done_i       (scrub_done),
    .reg_req_i          (ras_reg_req),
    .reg_rsp_o          (ras_reg_rsp),
    .irq_o              (irq)
  );

  sf_rebuild u_rebuild (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .rebuild_cfg_i      (rebuild_cfg),
    .pop_cfg_i          (pop_cfg),
    .chan_state_i       (chan_state),
    .init_rd_en_o       (init_rd_en),
    .init_rd_addr_o     (init_rd_addr),
    .init_rd_data_i     (init_rd_data),
    .inj_valid_o        (inj_valid),
    .inj_cmd_o          (inj_cmd),
    .inj_ready_i        (inj_ready),
    .player_rewind_i    (rewind),
    .player_pos_o       (player_pos),
    .player_rewind_pos_i(rewind_pos),
    .player_held_i      (held),
    .player_retire_i    (retire),
    .player_retire_pos_i(retire_pos),
    .mrr_valid_i        (mrr_valid),
    .mrr_data_i         (mrr_data),
    .rb_set_valid_o     (rb_set_valid),
    .rb_set_chan_o      (rb_set_chan),
    .rb_set_state_o     (rb_set_state),
    .walk_active_o      (walk_active),
    .watermark_o        (watermark),
    .join_req_o         (join_req),
    .join_ack_i         (join_ack),
    .scrub_req_valid_i  (scrub_req_valid),
    .scrub_req_i        (scrub_req),
    .scrub_req_ready_o  (scrub_req_ready),
    .scrub_done_valid_o (scrub_done_valid),
    .scrub_done_o       (scrub_done),
    .mnt_req_valid_o    (mnt_req_valid),
    .mnt_req_o          (mnt_req),
    .mnt_req_ready_i    (2'b11),
    .mnt_done_valid_i   (2'b00),
    .mnt_done_i         ('0),
    .status_o           (rebuild_status)
  );

  // Scheduler stand-in: acknowledge a quiesce a few cycles after it is asked for
  logic [3:0] quiesce_delay = '0;
  int unsigned quiesce_seen = 0;

  always @(posedge clk) begin
    quiesce_delay <= {quiesce_delay[2:0], quiesce_req};
    quiesce_ack   <= {2{quiesce_delay[3] && quiesce_req}};
    if (quiesce_req && !quiesce_delay[0]) quiesce_seen++;
  end

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle in which pready was last high
  longint unsigned pready_cycle = 0;

  always @(posedge clk) begin
    if (pready) pready_cycle <= cycle;
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR @%0d: %s", cycle, what);
    end
  endfunction

  // APB master; wait_states holds the count of the last access
  int unsigned wait_states = 0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waits;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!pready && waits < 64);
    check(pready, $sformatf("pready within 64 cycles at 0x%04x", addr));
    wait_states = waits - 1;
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit          err;
    apb(1'b1, addr, data, strb, unused, err);
    check(!err, $sformatf("write to 0x%04x gave pslverr", addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    check(!err, $sformatf("read of 0x%04x gave pslverr", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === value, $sformatf("%s: 0x%04x read 0x%08x, expected 0x%08x", what, addr, data, value));
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr);
    logic [31:0] data;
    bit          err;
    apb(write, addr, 32'hffff_ffff, 4'hf, data, err);
    check(err, $sformatf("%s of 0x%04x should give pslverr", write ? "write" : "read", addr));
    check(write || data == '0, $sformatf("erroring read of 0x%04x returned data", addr));
  endtask

  // Register vectors from the register description
  logic [15:0] vec_addr [MaxVectors];
  logic [3:0]  vec_access [MaxVectors];
  logic [31:0] vec_reset [MaxVectors];
  logic [31:0] vec_mask [MaxVectors];
  int unsigned num_vectors = 0;

  task automatic load_vectors();
    string path;
    int    fd;
    int    got;
    if (!$value$plusargs("VECTORS=%s", path)) path = "reg_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(fd) && num_vectors < MaxVectors) begin
      got = $fscanf(fd, "%h %h %h %h\n", vec_addr[num_vectors], vec_access[num_vectors],
                    vec_reset[num_vectors], vec_mask[num_vectors]);
      if (got == 4) num_vectors++;
    end
    $fclose(fd);
    $display("loaded %0d register vectors", num_vectors);
  endtask

  // Test results in the suite's format
  int unsigned test_errors;
  string       test_name;

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = errors;
  endtask

  task automatic end_test();
    if (errors == test_errors) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
  endtask

  // Reset values of every register and array element
  task automatic test_reset_values();
    begin_test("reset_values");
    for (int unsigned i = 0; i < num_vectors; i++) begin
      logic [31:0] expected;
      expected = (vec_access[i] == 4'd3 || vec_access[i] == 4'd4) ? 32'd0 : vec_reset[i];
      expect_read(vec_addr[i], expected, "reset value");
    end
    end_test();
  endtask

  // Write and read back every RW register, then put the reset values back
  task automatic test_read_back();
    begin_test("read_back");
    for (int unsigned i = 0; i < num_vectors; i++) begin
      logic [31:0] pattern;
      if (vec_access[i] != 4'd0 || vec_addr[i] == 16'h0000) continue;
      pattern = $urandom();
      wr(vec_addr[i], pattern);
      expect_read(vec_addr[i], pattern & vec_mask[i], "read back");
      wr(vec_addr[i], ~pattern);
      expect_read(vec_addr[i], ~pattern & vec_mask[i], "read back inverted");
      wr(vec_addr[i], vec_reset[i]);
    end

    // Read-only registers ignore writes without an error
    for (int unsigned i = 0; i < num_vectors; i++) begin
      if (vec_access[i] != 4'd1 || vec_addr[i] == 16'h0004) continue;
      if (vec_addr[i] >= 16'h1000) continue;
      wr(vec_addr[i], 32'hdead_beef);
      expect_read(vec_addr[i], vec_reset[i], "read-only after write");
    end
    end_test();
  endtask

  // Byte strobes in the core and the RAS window
  task automatic test_strobes();
    begin_test("strobes");
    wr(16'h0410, 32'h1122_3344);
    wr(16'h0410, 32'haabb_ccdd, 4'b0101);
    expect_read(16'h0410, 32'h11bb_33dd, "HOST_FLOOR after partial write");
    check(host_cfg.rd_floor[2] == 8'hbb && host_cfg.rd_floor[1] == 8'h33, "rd_floor follows HOST_FLOOR");
    wr(16'h0410, 32'h1010_1010);

    wr(16'h1100 + 4 * 7, 32'h0000_1315);
    wr(16'h1100 + 4 * 7, 32'h0000_1900, 4'b0010);
    expect_read(16'h1100 + 4 * 7, 32'h0000_1915, "MARK[7] after partial write");
    check(marks[0][1][2][0].valid && marks[0][1][2][0].dev == 4'h5 && marks[0][1][2][1].valid
          && marks[0][1][2][1].dev == 4'h9, "MARK[7] drives group 0, rank 1, channel 2");
    wr(16'h1100 + 4 * 7, 32'h0);
    expect_read(16'h1100 + 4 * 7, 32'h0, "MARK[7] cleared");
    end_test();
  endtask

  // Return slot floors and caps reach the host at reset and after writes
  task automatic test_host_slots();
    begin_test("host_slots");
    for (int p = 0; p < NumPorts; p++) begin
      check(host_cfg.rd_floor[p] == 8'd16 && host_cfg.rd_cap[p] == 8'd80,
            $sformatf("port %0d floor and cap at reset", p));
    end
    wr(16'h0414, 32'h80ff_0102);
    expect_read(16'h0414, 32'h80ff_0102, "HOST_CAP written");
    check(host_cfg.rd_cap[0] == 8'h02 && host_cfg.rd_cap[1] == 8'h01 && host_cfg.rd_cap[2] == 8'hff
          && host_cfg.rd_cap[3] == 8'h80, "rd_cap follows HOST_CAP");
    wr(16'h0414, 32'h5566_7788, 4'b1010);
    expect_read(16'h0414, 32'h55ff_7702, "HOST_CAP after partial write");
    check(host_cfg.rd_cap[3] == 8'h55 && host_cfg.rd_cap[1] == 8'h77 && host_cfg.rd_cap[0] == 8'h02,
          "rd_cap follows a partial write");
    wr(16'h0410, 32'h0020_0840);
    check(host_cfg.rd_floor[0] == 8'h40 && host_cfg.rd_floor[1] == 8'h08 && host_cfg.rd_floor[2] == 8'h20
          && host_cfg.rd_floor[3] == 8'h00, "rd_floor follows HOST_FLOOR");
    check(host_cfg.rd_cap[3] == 8'h55, "HOST_FLOOR leaves rd_cap alone");
    wr(16'h0410, 32'h1010_1010);
    wr(16'h0414, 32'h5050_5050);
    expect_read(16'h0410, 32'h1010_1010, "HOST_FLOOR restored");
    expect_read(16'h0414, 32'h5050_5050, "HOST_CAP restored");
    end_test();
  endtask

  // Unmapped addresses
  task automatic test_errors_unmapped();
    begin_test("pslverr");
    expect_error(1'b0, 16'h000c);
    expect_error(1'b1, 16'h000c);
    expect_error(1'b0, 16'h0174);
    expect_error(1'b0, 16'h0ffc);
    expect_error(1'b0, 16'h1030);
    expect_error(1'b1, 16'h1ffc);
    expect_error(1'b0, 16'h1840);
    expect_error(1'b0, 16'h2800);
    expect_error(1'b1, 16'hfffc);
    check(wait_states == 2, $sformatf("pslverr after %0d wait states, expected 2", wait_states));
    expect_read(16'h0010, 32'h0000_042c, "POP unchanged by erroring writes");
    check(wait_states == 3, $sformatf("core read after %0d wait states, expected 3", wait_states));
    end_test();
  endtask

  // Shadow timing commit through the quiesce handshake
  task automatic test_commit();
    logic [31:0] status;
    int unsigned polls;
    int unsigned seen_before;
    begin_test("commit");
    seen_before = quiesce_seen;
    wr(16'h0200, 32'h0000_0022);
    wr(16'h0260, 32'h0000_0123);
    expect_read(16'h0100, 32'd6, "active RCD before commit");
    wr(16'h0000, 32'h0000_0004);
    polls = 0;
    do begin
      rd(16'h0004, status);
      polls++;
    end while (status[2] && polls < 20);
    check(!status[2], "COMMIT_PENDING clears");
    check(quiesce_seen == seen_before + 1, "one quiesce request per commit");
    expect_read(16'h0100, 32'h0000_0022, "active RCD after commit");
    expect_read(16'h0160, 32'h0000_0123, "active RFCSB after commit");
    check(timing_cfg.rcd == 8'h22 && timing_cfg.rfcsb == 10'h123, "timing_cfg follows the active set");
    repeat (8) @(posedge clk);
    check(!quiesce_req, "quiesce request released");
    end_test();
  endtask

  // Init-list window and the player
  typedef struct {
    int unsigned opcode;
    int unsigned chan_mask;
    int unsigned sub_mask;
    int unsigned rank_mask;
    int unsigned bg;
    int unsigned bank;
    int unsigned row;
    int unsigned ap;
    int unsigned wait_cycles;
  } entry_t;

  function automatic logic [63:0] pack_entry(input entry_t e);
    return 64'(e.opcode) | (64'(e.chan_mask) << 5) | (64'(e.sub_mask) << 10) | (64'(e.rank_mask) << 12)
         | (64'(e.bg) << 16) | (64'(e.bank) << 19) | (64'(e.row) << 21) | (64'(e.ap) << 39)
         | (64'(e.wait_cycles) << 48);
  endfunction

  typedef struct {
    longint unsigned cycle;
    inj_cmd_t        cmd;
    int unsigned     pos;
  } seen_t;

  seen_t seen [NumGroups][$];

  always @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) begin
      if (inj_valid[g] && inj_ready[g])
        seen[g].push_back('{cycle: cycle, cmd: inj_cmd[g], pos: int'(player_pos[g])});
    end
  end

  // Expected command of an entry for one rank, built from the entry format
  function automatic inj_cmd_t expected_cmd(input entry_t e, input int unsigned rank);
    inj_cmd_t cmd;
    cmd           = '0;
    cmd.chan_mask = 5'(e.chan_mask);
    if (e.opcode < 16) begin
      cmd.row_slot = 1'b1;
      cmd.row.op   = row_op_e'(e.opcode);
      cmd.row.rank = 2'(rank);
      cmd.row.bg   = 3'(e.bg);
      cmd.row.bank = 2'(e.bank);
      cmd.row.row  = 18'(e.row);
    end else begin
      cmd.col.op      = col_op_e'(e.opcode - 16);
      cmd.col.ap      = 1'(e.ap);
      cmd.col.rank    = 2'(rank);
      cmd.col.bg      = 3'(e.bg);
      cmd.col.bank    = 2'(e.bank);
      cmd.col.col     = 7'(e.row);
      cmd.col.mr_addr = 8'(e.row);
      cmd.col.mr_data = 8'(e.row >> 8);
    end
    return cmd;
  endfunction

  function automatic bit sends(input entry_t e);
    return ((e.opcode >= 1 && e.opcode <= 12) || e.opcode == 19 || e.opcode == 20) && e.rank_mask != 0
        && e.sub_mask != 0;
  endfunction

  task automatic load_list(input entry_t list[$]);
    foreach (list[i]) begin
      logic [63:0] word;
      word = pack_entry(list[i]);
      wr(16'h2000 + 16'(8 * i), word[31:0]);
      wr(16'h2004 + 16'(8 * i), word[63:32]);
    end
  endtask

  task automatic play_and_check(input entry_t list[$], input bit exact_timing, input string what);
    logic [31:0] status;
    logic [31:0] unused;
    bit          err;
    int unsigned polls;
    int unsigned index [NumGroups];
    longint unsigned base;
    longint unsigned start;

    for (int g = 0; g < NumGroups; g++) seen[g].delete();
    wr(16'h0704, 32'(list.size()));
    wr(16'h0000, 32'h0000_0002);

    // The window is closed while the list plays
    apb(1'b0, 16'h2000, '0, '0, unused, err);
    check(err, {what, ": init-list read while busy gives pslverr"});
    check(wait_states == 2, $sformatf("%s: pslverr after %0d wait states, expected 2", what, wait_states));
    rd(16'h0004, status);
    check(status[0] && !status[1], {what, ": INIT_BUSY while playing"});

    polls = 0;
    do begin
      rd(16'h0004, status);
      polls++;
    end while (!status[1] && polls < 200);
    check(status[1] && !status[0], {what, ": INIT_DONE at the end"});

    // Entry i starts when the one before has sent all its ranks and waited;
    // an entry without commands takes one cycle before its wait.
    start = 0;
    for (int g = 0; g < NumGroups; g++) index[g] = 0;
    base = seen[0].size() != 0 ? seen[0][0].cycle : 0;
    foreach (list[i]) begin
      int unsigned ranks;
      ranks = 0;
      for (int r = 0; r < MaxRanks; r++) begin
        if (!list[i].rank_mask[r] || !sends(list[i])) continue;
        for (int g = 0; g < NumGroups; g++) begin
          if (!list[i].sub_mask[g]) continue;
          if (index[g] >= seen[g].size()) begin
            check(1'b0, $sformatf("%s: group %0d missing command of entry %0d", what, g, i));
            continue;
          end
          check(seen[g][index[g]].cmd == expected_cmd(list[i], r),
                $sformatf("%s: group %0d entry %0d rank %0d command %p", what, g, i, r, seen[g][index[g]].cmd));
          if (exact_timing) begin
            check(seen[g][index[g]].cycle == base + start + ranks,
                  $sformatf("%s: group %0d entry %0d rank %0d at cycle %0d, expected %0d", what, g, i, r,
                            seen[g][index[g]].cycle - base, start + ranks));
          end
          index[g]++;
        end
        ranks++;
      end
      start += (ranks == 0 ? 1 : ranks) + list[i].wait_cycles;
    end
    for (int g = 0; g < NumGroups; g++) begin
      check(index[g] == seen[g].size(), $sformatf("%s: group %0d sent %0d commands, expected %0d", what, g,
                                                  seen[g].size(), index[g]));
    end
  endtask

  task automatic test_init_list();
    entry_t list[$];
    begin_test("init_window");
    wr(16'h2010, 32'h1234_5678);
    wr(16'h2014, 32'h9abc_def0);
    expect_read(16'h2010, 32'h1234_5678, "entry 2 low");
    expect_read(16'h2014, 32'h9abc_def0, "entry 2 high");
    check(wait_states == 3, $sformatf("init-list read after %0d wait states, expected 3", wait_states));
    wr(16'h2010, 32'h0000_00aa, 4'b0001);
    check(wait_states == 3, $sformatf("init-list write after %0d wait states, expected 3", wait_states));
    expect_read(16'h2010, 32'h1234_5678, "low word waits for the high word");
    wr(16'h2014, 32'h0000_5500, 4'b0010);
    expect_read(16'h2010, 32'h1234_56aa, "staged low byte committed");
    expect_read(16'h2014, 32'h9abc_55f0, "high word byte strobe");
    end_test();

    begin_test("player_exact");
    list.push_back('{20, 5'h1f, 3, 4'b0011, 0, 0, (8 << 8) | 13, 0, 3});
    list.push_back('{5, 5'h1f, 1, 4'b0001, 0, 0, 0, 0, 0});
    list.push_back('{1, 5'h02, 2, 4'b0100, 5, 2, 18'h2abcd, 0, 2});
    list.push_back('{0, 5'h1f, 3, 4'b0000, 0, 0, 0, 0, 4});
    list.push_back('{17, 5'h1f, 3, 4'b1001, 3, 1, 7'h55, 1, 0});
    list.push_back('{4, 5'h1f, 3, 4'b1001, 3, 1, 0, 0, 0});
    list.push_back('{19, 5'h10, 1, 4'b0001, 0, 0, 46, 0, 1});
    load_list(list);
    inj_ready = '1;
    play_and_check(list, 1'b1, "exact");
    end_test();

    begin_test("player_backpressure");
    for (int i = 0; i < 24; i++) begin
      entry_t e;
      e.opcode      = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 12) : $urandom_range(16, 20);
      e.chan_mask   = $urandom_range(1, 31);
      e.sub_mask    = $urandom_range(1, 3);
      e.rank_mask   = $urandom_range(1, 15);
      e.bg          = $urandom_range(0, 7);
      e.bank        = $urandom_range(0, 3);
      e.row         = $urandom_range(0, 18'h3ffff);
      e.ap          = $urandom_range(0, 1);
      e.wait_cycles = $urandom_range(0, 3);
      list.push_back(e);
    end
    load_list(list);
    fork
      begin : jitter
        forever begin
          @(posedge clk);
          inj_ready <= 2'($urandom());
        end
      end
      play_and_check(list, 1'b0, "backpressure");
    join_any
    disable fork;
    // The jitter loop may have scheduled a last update in this time step
    @(posedge clk);
    inj_ready <= '1;
    @(posedge clk);
    end_test();
  endtask

  // MRR capture
  task automatic test_mrr();
    begin_test("mrr");
    @(posedge clk);
    mrr_valid[1] <= 1'b1;
    mrr_data[1]  <= {8'h55, 8'h44, 8'h33, 8'h22, 8'h11};
    @(posedge clk);
    mrr_valid <= '0;
    expect_read(16'h0718, 32'h4433_2211, "MRR_G1_LO");
    expect_read(16'h071c, 32'h0000_0055, "MRR_G1_HI");
    expect_read(16'h0710, 32'h0, "MRR_G0_LO untouched");
    end_test();
  endtask

  // Decode events, counters, log and interrupt
  function automatic dec_event_t clean_event(input logic [1:0] rank, input logic [17:0] row);
    dec_event_t ev;
    ev           = '0;
    ev.addr.rank = rank;
    ev.addr.row  = row;
    ev.addr.bg   = 3'd2;
    ev.addr.col  = 7'd9;
    return ev;
  endfunction

  task automatic send_events(input logic [1:0] valid, input dec_event_t ev0, input dec_event_t ev1);
    @(posedge clk);
    event_valid  <= valid;
    dec_event[0] <= ev0;
    dec_event[1] <= ev1;
    @(posedge clk);
    event_valid <= '0;
  endtask

  task automatic test_ras();
    dec_event_t ev;
    dec_event_t ue;
    logic [31:0] data;
    begin_test("ras_counts");
    ev                 = clean_event(2'd1, 18'h155);
    ev.chan_result[2]  = CH_OK_CORR;
    ev.corr_dev[2]     = 4'd7;
    send_events(2'b01, ev, '0);
    repeat (4) @(posedge clk);
    expect_read(16'h1048, 32'd1, "CHAN_CE2");
    expect_read(16'h1080, 32'd1, "LINE_CE");
    expect_read(16'h1200 + 16'(4 * (((0 * 4 + 1) * 5 + 2) * 10 + 7)), 32'd1, "DEV_CE g0 r1 c2 d7");
    expect_read(16'h1020, 32'd1, "LOG_STATUS count");
    expect_read(16'h1028, 32'(ev.addr), "LOG_ADDR");
    expect_read(16'h102c, 32'h8000_0074, "LOG_INFO CE channel 2 device 7");
    expect_read(16'h1010, 32'h0000_0002, "IRQ_STATUS CE");
    check(wait_states == 3, $sformatf("RAS read after %0d wait states, expected 3", wait_states));
    check(!irq, "irq low while disabled");
    wr(16'h1014, 32'h0000_0002, 4'b0001);
    check(wait_states == 6, $sformatf("partial RAS write after %0d wait states, expected 6", wait_states));
    repeat (2) @(posedge clk);
    check(irq, "irq high once enabled");
    wr(16'h1010, 32'h0000_0002);
    repeat (2) @(posedge clk);
    check(!irq, "irq low after W1C");
    wr(16'h1024, 32'h1);
    expect_read(16'h1020, 32'd0, "log empty after pop");
    expect_read(16'h102c, 32'd0, "LOG_INFO invalid when empty");

    // Both groups in one cycle
    ue             = clean_event(2'd0, 18'h3);
    ue.ue          = 1'b1;
    ue.suspect[3]  = 1'b1;
    ue.suspect[1]  = 1'b1;
    ue.chan_result[1] = CH_ERASED;
    ue.chan_result[3] = CH_ERASED;
    send_events(2'b11, ue, ue);
    repeat (4) @(posedge clk);
    expect_read(16'h1084, 32'd2, "LINE_UE");
    expect_read(16'h1064, 32'd2, "CHAN_UE1");
    expect_read(16'h106c, 32'd2, "CHAN_UE3");
    expect_read(16'h1020, 32'd2, "two log entries");
    expect_read(16'h102c, 32'h8000_0102, "LOG_INFO UE group 0 channel 1");
    wr(16'h1024, 32'h1);
    expect_read(16'h102c, 32'h8000_0103, "LOG_INFO UE group 1 channel 1");
    wr(16'h1024, 32'h1);

    // A killed channel rebuilt from parity is not an error of its own
    wr(16'h1004, 32'h0000_0010);
    ev                = clean_event(2'd0, 18'h4);
    ev.chan_result[0] = CH_ERASED;
    ev.rebuilt[0]     = 1'b1;
    send_events(2'b01, ev, '0);
    repeat (4) @(posedge clk);
    expect_read(16'h1080, 32'd1, "LINE_CE unchanged by a degraded read");
    expect_read(16'h1020, 32'd0, "no log entry for a degraded read");
    wr(16'h1004, 32'h0000_0000);

    // Orphans and overflow
    @(posedge clk);
    orphan <= {2{5'b10101}};
    @(posedge clk);
    orphan <= '0;
    repeat (4) @(posedge clk);
    expect_read(16'h108c, 32'd6, "ORPHAN count");
    for (int i = 0; i < 18; i++) send_events(2'b11, ue, ue);
    repeat (4) @(posedge clk);
    expect_read(16'h1020, 32'h0006_0020, "two orphan entries, then full with six lost");
    rd(16'h1010, data);
    check(data[4] && data[0] && data[6], "IRQ_STATUS UE, LOG_OVERFLOW and ORPHAN");
    end_test();

    begin_test("chan_state");
    wr(16'h1010, 32'hffff_ffff);
    wr(16'h1004, 32'h0000_0013);
    expect_read(16'h1000, 32'h0000_0040, "channel 3 killed by CHAN_CMD");
    check(chan_state[3] == CH_KILLED, "chan_state_o follows CHAN_CMD");
    @(posedge clk);
    alert_stuck[1] <= 1'b1;
    repeat (4) @(posedge clk);
    alert_stuck <= '0;
    expect_read(16'h1000, 32'h0000_0044, "a stuck alert kills even a second channel");
    rd(16'h1010, data);
    check(data[3] && !data[8], "CHAN_KILL raised, SECOND_CHAN not");
    wr(16'h1004, 32'h0000_0001);
    wr(16'h1004, 32'h0000_0003);
    expect_read(16'h1000, 32'h0, "firmware returns channels to HEALTHY while disabled");
    wr(16'h1004, 32'h0000_0023);
    wr(16'h1004, 32'h0000_0033);
    expect_read(16'h1000, 32'h0, "ISOLATED and REBUILDING writes are ignored");
    wr(16'h0000, 32'h0000_0001);
    check(host_cfg.enable, "CTRL.ENABLE drives host_cfg");
    wr(16'h1004, 32'h0000_0012);
    wr(16'h1004, 32'h0000_0002);
    check(wait_states == 2, $sformatf("ignored HEALTHY write after %0d wait states, expected 2", wait_states));
    expect_read(16'h1000, 32'h0000_0010, "HEALTHY write ignored while enabled");
    wr(16'h0000, 32'h0000_0000);
    wr(16'h1004, 32'h0000_0002);
    expect_read(16'h1000, 32'h0, "HEALTHY write accepted once disabled");
    end_test();
  endtask

  // Leaky buckets, automatic marks and the channel kill policy
  function automatic dec_event_t ce_event(input logic [1:0] rank, input int unsigned chan, input logic [3:0] dev);
    dec_event_t ev;
    ev                   = clean_event(rank, 18'h77);
    ev.chan_result[chan] = CH_OK_CORR;
    ev.corr_dev[chan]    = dev;
    return ev;
  endfunction

  task automatic drain_log();
    logic [31:0] status;
    rd(16'h1020, status);
    repeat (status[5:0]) wr(16'h1024, 32'h1);
  endtask

  task automatic ce_burst(input int unsigned group, input logic [1:0] rank, input int unsigned chan,
                          input logic [3:0] dev, input int unsigned count);
    repeat (count) begin
      if (group == 0) send_events(2'b01, ce_event(rank, chan, dev), '0);
      else send_events(2'b10, '0, ce_event(rank, chan, dev));
    end
    repeat (4) @(posedge clk);
  endtask

  // One decode event into the RAS unit in the given cycle
  task automatic event_at(input longint unsigned when, input int unsigned group, input dec_event_t ev);
    do @(negedge clk); while (cycle < when);
    check(cycle == when, $sformatf("event due in cycle %0d, sent in %0d", when, cycle));
    event_valid[group] <= 1'b1;
    dec_event[group]   <= ev;
    @(negedge clk);
    event_valid <= '0;
  endtask

  // Bucket 13 of group 0 (rank 1, channel 2, device 3) sits at THRESHOLD 3 while LEAK goes from
  // zero to leak. Its leak of the given sweep falls leak + 13 cycles after the value takes effect,
  // plus one sweep period per sweep before it, and it holds one count when that leak comes. The
  // next charge meets the leak or comes one cycle later, and only a skipped leak lets the charge
  // after it take a mark.
  task automatic leak_trial(input int unsigned leak, input int unsigned sweep, input bit meets);
    localparam int unsigned Bucket = 13;
    longint unsigned leak_cycle;
    int unsigned period;
    string what;
    period = leak * ((41 + leak - 1) / leak);
    what = $sformatf("LEAK %0d, sweep %0d: charge %s", leak, sweep,
                     meets ? "in the leak cycle" : "one cycle after the leak");
    wr(16'h0600, 32'h0001_0003);
    repeat (200) @(posedge clk);
    wr(16'h0600, 32'h0000_0003);
    repeat (48) @(posedge clk);
    ce_burst(0, 2'd1, 2, 4'd3, 1 + sweep);
    wr(16'h0600, (32'(leak) << 16) | 32'h3);
    @(negedge clk);
    leak_cycle = pready_cycle - 1 + leak + Bucket + sweep * period;
    event_at(leak_cycle - (meets ? 1 : 0), 0, ce_event(2'd1, 2, 4'd3));
    ce_burst(0, 2'd1, 2, 4'd3, 1);
    expect_read(16'h1100 + 4 * 7, meets ? 32'h0000_0013 : 32'h0, what);
    wr(16'h1100 + 4 * 7, 32'h0);
  endtask

  task automatic test_buckets();
    logic [31:0] data;
    dec_event_t  ue;
    begin_test("buckets");
    drain_log();
    wr(16'h1010, 32'hffff_ffff);
    wr(16'h0600, 32'h0000_0003);
    wr(16'h0604, 32'h0000_0001);
    wr(16'h0608, 32'h0000_1003);

    // Three corrections take the first mark of group 1, rank 2, channel 4
    ce_burst(1, 2'd2, 4, 4'd6, 2);
    expect_read(16'h1100 + 4 * 34, 32'h0, "no mark below the threshold");
    ce_burst(1, 2'd2, 4, 4'd6, 1);
    expect_read(16'h1100 + 4 * 34, 32'h0000_0016, "first mark taken");
    check(marks[1][2][4][0].valid && marks[1][2][4][0].dev == 4'd6, "marks_o shows the new mark");
    rd(16'h1010, data);
    check(data[7], "IRQ_STATUS.MARK");
    rd(16'h1020, data);
    check(data[5:0] == 6'd4, "three CE entries and one mark entry");
    repeat (3) wr(16'h1024, 32'h1);
    expect_read(16'h102c, 32'h8000_0669, "LOG_INFO mark group 1 channel 4 device 6");
    expect_read(16'h1028, 32'h8000_0000, "LOG_ADDR carries the rank");
    wr(16'h1024, 32'h1);

    // A marked device charges nothing; the next device takes the second mark
    ce_burst(1, 2'd2, 4, 4'd6, 6);
    expect_read(16'h1100 + 4 * 34, 32'h0000_0016, "marked device charges nothing");
    ce_burst(1, 2'd2, 4, 4'd1, 3);
    expect_read(16'h1100 + 4 * 34, 32'h0000_1116, "second mark taken");

    // With both marks used the channel bucket fills and the channel is killed
    expect_read(16'h1000, 32'h0, "all channels healthy");
    ce_burst(1, 2'd2, 4, 4'd2, 3);
    expect_read(16'h1000, 32'h0000_0100, "channel 4 killed by its bucket");
    rd(16'h1010, data);
    check(data[3], "IRQ_STATUS.CHAN_KILL");

    // Another channel over its threshold stays in service
    wr(16'h1010, 32'hffff_ffff);
    ue                = clean_event(2'd0, 18'h9);
    ue.ue             = 1'b1;
    ue.suspect[2]     = 1'b1;
    ue.multi_dev[2]   = 1'b1;
    ue.chan_result[2] = CH_ERASED;
    send_events(2'b01, ue, '0);
    repeat (4) @(posedge clk);
    expect_read(16'h1000, 32'h0000_0100, "second channel stays in service");
    rd(16'h1010, data);
    check(data[8] && !data[3], "SECOND_CHAN raised, no CHAN_KILL");
    wr(16'h1004, 32'h0000_0004);

    // Leak: two corrections drain away before a third arrives
    wr(16'h0600, 32'h0032_0003);
    ce_burst(0, 2'd3, 0, 4'd9, 2);
    repeat (200) @(posedge clk);
    ce_burst(0, 2'd3, 0, 4'd9, 2);
    expect_read(16'h1100 + 4 * 15, 32'h0, "leaked bucket stays below the threshold");
    ce_burst(0, 2'd3, 0, 4'd9, 1);
    expect_read(16'h1100 + 4 * 15, 32'h0000_0019, "mark after the leak");

    // Leak and charge of one bucket in one cycle
    leak_trial(64, 0, 1'b0);
    leak_trial(64, 0, 1'b1);
    leak_trial(20, 1, 1'b0);
    leak_trial(20, 1, 1'b1);
    leak_trial(1, 1, 1'b0);
    leak_trial(1, 1, 1'b1);

    wr(16'h0600, 32'h1000_0010);
    wr(16'h0604, 32'h1000_0040);
    wr(16'h0608, 32'h0000_1000);
    end_test();
  endtask

  // Rebuild join handshake, forced from outside because the walk does not raise it yet
  task automatic test_join();
    bit early;
    begin_test("join_handshake");
    early = 1'b0;
    force join_req = 1'b1;
    fork
      begin : watch
        forever begin
          @(posedge clk);
          if (join_ack && quiesce_ack != '1) early = 1'b1;
        end
      end
      begin : wait_ack
        int unsigned waited;
        waited = 0;
        while (!join_ack && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        repeat (4) @(posedge clk);
      end
    join_any
    disable fork;
    check(join_ack, "join acknowledged");
    check(!early, "join acknowledged only while both groups are quiesced");
    release join_req;
    repeat (10) @(posedge clk);
    check(!join_ack, "join acknowledge drops with the request");
    end_test();
  endtask

  // A retry rewinds each group to its first unretired position; the list is done only once no
  // group holds an unretired command
  task automatic test_rewind();
    entry_t      list[$];
    logic [31:0] status;
    int unsigned waited;
    int unsigned polls;
    int unsigned sent_before [NumGroups];
    begin_test("player_rewind");
    list.push_back('{20, 5'h1f, 3, 4'b0001, 0, 0, (8'h11 << 8) | 8'd40, 0, 2});
    list.push_back('{20, 5'h1f, 3, 4'b0011, 0, 0, (8'h22 << 8) | 8'd41, 0, 2});
    list.push_back('{19, 5'h1f, 3, 4'b0001, 0, 0, 8'd46, 0, 60});
    list.push_back('{4, 5'h1f, 3, 4'b0001, 0, 0, 0, 0, 0});
    load_list(list);
    for (int g = 0; g < NumGroups; g++) seen[g].delete();
    held <= '1;
    wr(16'h0704, 32'(list.size()));
    wr(16'h0000, 32'h0000_0002);

    // Entries 0 to 2 go out, then the player waits after the MRR
    waited = 0;
    while (seen[0].size() < 4 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    check(seen[0].size() == 4 && seen[1].size() == 4, "entries 0 to 2 sent before the rewind");
    check(seen[0].size() == 4 && seen[0][2].pos == (1 << 2 | 1) && seen[0][3].pos == (2 << 2),
          "positions of entry 1 rank 1 and entry 2");

    // Group 0 lost entry 1 rank 1 and everything after it, group 1 lost nothing
    for (int g = 0; g < NumGroups; g++) sent_before[g] = seen[g].size();
    rewind     <= 2'b01;
    rewind_pos[0] <= (InitAddrWidth + RankWidth)'(1 << 2 | 1);
    @(posedge clk);
    rewind <= '0;
    waited = 0;
    while (seen[0].size() < sent_before[0] + 3 && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    check(seen[0].size() == sent_before[0] + 3, $sformatf("group 0 resent %0d commands, expected 3",
                                                     seen[0].size() - sent_before[0]));
    check(seen[1].size() == sent_before[1] + 1, $sformatf("group 1 sent %0d commands after the rewind, expected 1",
                                                     seen[1].size() - sent_before[1]));
    if (seen[0].size() == sent_before[0] + 3) begin
      check(seen[0][sent_before[0]].cmd == expected_cmd(list[1], 1), "group 0 resumes at entry 1 rank 1");
      check(seen[0][sent_before[0] + 1].cmd == expected_cmd(list[2], 0), "group 0 resends the MRR");
      check(seen[0][sent_before[0] + 2].cmd == expected_cmd(list[3], 0), "group 0 goes on with entry 3");
    end
    if (seen[1].size() == sent_before[1] + 1) begin
      check(seen[1][sent_before[1]].cmd == expected_cmd(list[3], 0), "group 1 goes on with entry 3 alone");
    end

    // Done waits for the issue stages to retire what they hold
    repeat (20) @(posedge clk);
    rd(16'h0004, status);
    check(status[0] && !status[1], "INIT_BUSY while a group holds unretired commands");
    held <= '0;
    polls = 0;
    do begin
      rd(16'h0004, status);
      polls++;
    end while (!status[1] && polls < 200);
    check(status[1] && !status[0], "list completes once nothing is held");
    end_test();
  endtask

  // Retirement of one list command in one group, on the CA lane (0) or the read lane (1)
  task automatic retire_cmd(input int unsigned group, input int unsigned lane, input int unsigned entry,
                            input int unsigned rank);
    retire[group][lane]     <= 1'b1;
    retire_pos[group][lane] <= (InitAddrWidth + RankWidth)'(entry << 2 | rank);
    @(posedge clk);
    retire[group][lane] <= 1'b0;
  endtask

  // Positions sent to a group since a given count, as entry * 4 + rank
  function automatic string positions(input int unsigned group, input int unsigned from);
    string text;
    text = "";
    for (int i = from; i < seen[group].size(); i++) text = {text, $sformatf(" %0d", seen[group][i].pos)};
    return text;
  endfunction

  // An MRR held behind reads while later MRWs of the list retire: the rewind resends only what the
  // retry returned, never a retired MRW
  task automatic test_rewind_retired();
    entry_t      list[$];
    logic [31:0] status;
    int unsigned waited;
    int unsigned polls;
    int unsigned sent_before [NumGroups];
    int unsigned expect_first [$];
    int unsigned expect_second [$];
    begin_test("player_rewind_retired");
    list.push_back('{19, 5'h1f, 3, 4'b0001, 0, 0, 8'd46, 0, 0});
    list.push_back('{20, 5'h1f, 3, 4'b0011, 0, 0, (8'h33 << 8) | 8'd42, 0, 0});
    list.push_back('{20, 5'h1f, 3, 4'b0001, 0, 0, (8'h44 << 8) | 8'd43, 0, 0});
    list.push_back('{19, 5'h1f, 3, 4'b0001, 0, 0, 8'd47, 0, 0});
    list.push_back('{20, 5'h1f, 3, 4'b0001, 0, 0, (8'h55 << 8) | 8'd44, 0, 3});
    load_list(list);
    for (int g = 0; g < NumGroups; g++) seen[g].delete();
    held <= '1;
    wr(16'h0704, 32'(list.size()));
    wr(16'h0000, 32'h0000_0002);

    waited = 0;
    while (seen[0].size() < 6 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    check(seen[0].size() == 6 && seen[1].size() == 6, "entries 0 to 4 sent before the alert");

    // Group 0: the MRRs of entries 0 and 3 wait in read order, the MRWs of entries 1 and 2 retire,
    // the MRW of entry 4 is still in its window. Group 1 retires everything, two lanes at once.
    fork
      begin
        retire_cmd(0, 0, 1, 0);
        retire_cmd(0, 0, 1, 1);
        retire_cmd(0, 0, 2, 0);
      end
      begin
        retire_cmd(1, 1, 0, 0);
        retire_cmd(1, 1, 3, 0);
      end
      begin
        retire_cmd(1, 0, 1, 0);
        retire_cmd(1, 0, 1, 1);
        retire_cmd(1, 0, 2, 0);
        retire_cmd(1, 0, 4, 0);
      end
    join
    repeat (2) @(posedge clk);

    for (int g = 0; g < NumGroups; g++) sent_before[g] = seen[g].size();
    rewind        <= 2'b01;
    rewind_pos[0] <= '0;
    @(posedge clk);
    rewind <= '0;
    expect_first = '{0 << 2, 3 << 2, 4 << 2};
    waited = 0;
    while (seen[0].size() < sent_before[0] + expect_first.size() && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(seen[0].size() == sent_before[0] + expect_first.size(),
          $sformatf("group 0 resent positions%s, expected 0 12 16", positions(0, sent_before[0])));
    if (seen[0].size() == sent_before[0] + expect_first.size()) begin
      foreach (expect_first[i]) begin
        check(seen[0][sent_before[0] + i].pos == expect_first[i],
              $sformatf("group 0 resend %0d at position %0d", i, seen[0][sent_before[0] + i].pos));
      end
      check(seen[0][sent_before[0] + 1].cmd == expected_cmd(list[3], 0), "resent MRR of entry 3");
      check(seen[0][sent_before[0] + 2].cmd == expected_cmd(list[4], 0), "resent MRW of entry 4");
    end
    check(seen[1].size() == sent_before[1], $sformatf("group 1 sent positions%s after the rewind",
                                                      positions(1, sent_before[1])));

    // A second alert: the resent MRR of entry 0 has retired, the one of entry 3 and the MRW of
    // entry 4 are returned again
    retire_cmd(0, 1, 0, 0);
    repeat (2) @(posedge clk);
    for (int g = 0; g < NumGroups; g++) sent_before[g] = seen[g].size();
    rewind        <= 2'b01;
    rewind_pos[0] <= (InitAddrWidth + RankWidth)'(3 << 2);
    @(posedge clk);
    rewind <= '0;
    expect_second = '{3 << 2, 4 << 2};
    waited = 0;
    while (seen[0].size() < sent_before[0] + expect_second.size() && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(seen[0].size() == sent_before[0] + expect_second.size(),
          $sformatf("group 0 resent positions%s, expected 12 16", positions(0, sent_before[0])));
    if (seen[0].size() == sent_before[0] + expect_second.size()) begin
      foreach (expect_second[i]) begin
        check(seen[0][sent_before[0] + i].pos == expect_second[i],
              $sformatf("group 0 second resend %0d at position %0d", i, seen[0][sent_before[0] + i].pos));
      end
    end
    check(seen[1].size() == sent_before[1], "group 1 sends nothing after the second rewind");

    // Every position of group 0 retired exactly once: 0, 4, 5 and 8 before, 12 and 16 now
    retire_cmd(0, 1, 3, 0);
    retire_cmd(0, 0, 4, 0);
    held <= '0;
    polls = 0;
    do begin
      rd(16'h0004, status);
      polls++;
    end while (!status[1] && polls < 200);
    check(status[1] && !status[0], "list completes once nothing is held");
    check(seen[0].size() == 6 + 3 + 2 && seen[1].size() == 6, "no command sent beyond the list");
    end_test();
  endtask

  // Sequence
  initial begin
    load_vectors();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    test_reset_values();
    test_read_back();
    test_strobes();
    test_host_slots();
    test_errors_unmapped();
    test_commit();
    test_init_list();
    test_join();
    test_rewind();
    test_rewind_retired();
    test_mrr();
    test_ras();
    test_buckets();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED: regs");
    else $display("TEST FAILED: regs: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(Period) * 400000);
    $display("TEST FAILED: regs: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
