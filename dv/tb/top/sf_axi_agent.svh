// AXI4 master of one port with the protocol checks of the slave side

class sf_axi_agent;
  int                port;
  virtual sf_axi_if  vif;
  virtual sf_sys_if  sys;
  sf_scoreboard      sb;
  sf_bus_account     account;

  // Requests waiting to be sent
  sf_axi_txn aw_queue[$];
  sf_axi_txn ar_queue[$];
  sf_axi_txn w_queue[$];

  // Requests on the bus and waiting for their response
  sf_axi_txn aw_cur;
  sf_axi_txn ar_cur;
  sf_axi_txn w_cur;
  int        w_beat;
  sf_axi_txn b_wait[$];
  sf_axi_txn r_wait[bit [7:0]][$];
  int        reads_open;
  int        writes_open;

  // Master behaviour
  bit        keep_limits = 1;
  int        max_reads   = PortReadDepth;
  int        max_writes  = PortWriteDepth;
  int        gap_max     = 0;
  int        bready_pct  = 100;
  int        rready_pct  = 100;

  // Counters for the throughput tests
  int        reads_done;
  int        writes_done;
  int        b_count_group[2];
  int        r_count_group[2];
  int        max_reads_seen;
  int        max_writes_seen;

  // Slave-side checks need last cycle's values
  local bit          prev_bvalid;
  local bit          prev_bready;
  local bit [7:0]    prev_bid;
  local bit [1:0]    prev_bresp;
  local bit          prev_rvalid;
  local bit          prev_rready;
  local bit [7:0]    prev_rid;
  local bit [1023:0] prev_rdata;
  local bit [1:0]    prev_rresp;
  local bit          prev_rlast;
  local int          aw_gap;
  local int          ar_gap;
  local int          w_gap;
  local bit          w_accepted;
  local sf_axi_txn   r_partial;

  function new(int port, virtual sf_axi_if vif, virtual sf_sys_if sys, sf_scoreboard sb);
    this.port = port;
    this.vif  = vif;
    this.sys  = sys;
    this.sb   = sb;
  endfunction

  function void queue(sf_axi_txn t);
    t.port = port;
    if (t.write) aw_queue.push_back(t);
    else ar_queue.push_back(t);
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && ar_queue.size() == 0 && w_queue.size() == 0 && aw_cur == null &&
           ar_cur == null && w_cur == null && reads_open == 0 && writes_open == 0;
  endfunction

  function int pending();
    return aw_queue.size() + ar_queue.size() + reads_open + writes_open + (aw_cur != null) + (ar_cur != null);
  endfunction

  local function void drive_idle();
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.arvalid = 0;
    vif.bready  = 0;
    vif.rready  = 0;
    vif.wlast   = 0;
  endfunction

  // Everything in flight is lost in a reset
  function void flush();
    sf_axi_txn all[$];
    all = {aw_queue, ar_queue, w_queue, b_wait};
    if (aw_cur != null) all.push_back(aw_cur);
    if (ar_cur != null) all.push_back(ar_cur);
    if (w_cur != null) all.push_back(w_cur);
    foreach (r_wait[id]) all = {all, r_wait[id]};
    foreach (all[i]) begin
      all[i].dropped = 1;
      all[i].done    = 1;
    end
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    b_wait.delete();
    r_wait.delete();
    aw_cur      = null;
    ar_cur      = null;
    w_cur       = null;
    r_partial   = null;
    reads_open  = 0;
    writes_open = 0;
    prev_bvalid = 0;
    prev_rvalid = 0;
  endfunction

  task run();
    drive_idle();
    vif.awcache = 0;
    vif.awprot  = 0;
    vif.awqos   = 0;
    vif.arcache = 0;
    vif.arprot  = 0;
    vif.arqos   = 0;
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n) sample(sys.cycle);
      @(negedge vif.clk);
      if (!sys.rst_n) begin
        drive_idle();
        if (!idle()) flush();
      end else begin
        drive();
      end
    end
  endtask

  // Handshakes of the cycle that just ended
  local function void sample(longint now);
    sf_axi_txn t;

    if (vif.awvalid && vif.awready && aw_cur != null) begin
      t = aw_cur;
      aw_cur = null;
      sb.write_accepted(t, now);
      if (account != null) account.accepted(t);
      b_wait.push_back(t);
      writes_open++;
      if (writes_open > max_writes_seen) max_writes_seen = writes_open;
      if (writes_open > PortWriteDepth)
        sf_tb_report::error($sformatf("port %0d accepted write %0d while %0d are outstanding", port,
                                      writes_open, PortWriteDepth));
    end

    w_accepted = vif.wvalid && vif.wready && w_cur != null;
    if (w_accepted) begin
      w_beat++;
      if (w_beat == w_cur.wdata.size()) begin
        w_cur.wlast_time = now;
        w_cur = null;
      end
    end

    // B: stable until ready, in AW order, after the last W beat
    if (prev_bvalid && !prev_bready) begin
      if (!vif.bvalid || vif.bid != prev_bid || vif.bresp != prev_bresp)
        sf_tb_report::error($sformatf("port %0d B changed before bready", port));
    end
    if (vif.bvalid) begin
      if (b_wait.size() == 0) begin
        sf_tb_report::error($sformatf("port %0d B with no write outstanding", port));
      end else begin
        t = b_wait[0];
        if (t.b_time < 0) t.b_time = now;
        if (vif.bid != t.id)
          sf_tb_report::error($sformatf("port %0d B id %0h, expected %0h (AW order)", port, vif.bid, t.id));
        if (t.wlast_time < 0 || t.wlast_time >= now)
          sf_tb_report::error($sformatf("port %0d B before the last W beat: %s", port, t.sprint()));
        if (vif.bready) begin
          void'(b_wait.pop_front());
          writes_open--;
          writes_done++;
          if (t.legal && t.in_range) b_count_group[t.group]++;
          sb.write_response(t, vif.bresp, now);
          if (account != null && vif.bresp != 2'b00) account.answered(t);
          t.done = 1;
        end
      end
    end
    prev_bvalid = vif.bvalid;
    prev_bready = vif.bready;
    prev_bid    = vif.bid;
    prev_bresp  = vif.bresp;

    if (vif.arvalid && vif.arready && ar_cur != null) begin
      t = ar_cur;
      ar_cur = null;
      sb.read_accepted(t, now);
      if (account != null) account.accepted(t);
      r_wait[t.id].push_back(t);
      reads_open++;
      if (reads_open > max_reads_seen) max_reads_seen = reads_open;
      if (reads_open > PortReadDepth)
        sf_tb_report::error($sformatf("port %0d accepted read %0d while %0d are outstanding", port,
                                      reads_open, PortReadDepth));
    end

    // R: stable until ready, in order per ID, rlast on the last beat
    if (prev_rvalid && !prev_rready) begin
      if (!vif.rvalid || vif.rid != prev_rid || vif.rdata != prev_rdata || vif.rresp != prev_rresp ||
          vif.rlast != prev_rlast)
        sf_tb_report::error($sformatf("port %0d R changed before rready", port));
    end
    if (vif.rvalid && vif.rready) begin
      if (!r_wait.exists(vif.rid) || r_wait[vif.rid].size() == 0) begin
        sf_tb_report::error($sformatf("port %0d R with id %0h and no read outstanding", port, vif.rid));
      end else begin
        t = r_wait[vif.rid][0];
        if (r_partial != null && r_partial != t)
          sf_tb_report::error($sformatf("port %0d R beat of id %0h between the beats of %s", port, vif.rid,
                                        r_partial.sprint()));
        if (t.first_r_time < 0) t.first_r_time = now;
        if (account != null) account.answered(t);
        t.rbeats.push_back(vif.rdata);
        t.beat_resp.push_back(vif.rresp);
        if (vif.rlast != (t.rbeats.size() == t.beats()))
          sf_tb_report::error($sformatf("port %0d rlast %0d on beat %0d of %0d: %s", port, vif.rlast,
                                        t.rbeats.size(), t.beats(), t.sprint()));
        r_partial = t;
        if (vif.rlast || t.rbeats.size() == t.beats()) begin
          r_partial = null;
          void'(r_wait[vif.rid].pop_front());
          reads_open--;
          reads_done++;
          if (t.legal && t.in_range) r_count_group[t.group]++;
          sb.read_response(t, now);
          t.done = 1;
        end
      end
    end
    prev_rvalid = vif.rvalid;
    prev_rready = vif.rready;
    prev_rid    = vif.rid;
    prev_rdata  = vif.rdata;
    prev_rresp  = vif.rresp;
    prev_rlast  = vif.rlast;
  endfunction

  // Next cycle's requests and readies
  local function void drive();
    sf_axi_txn t;

    // AW; its W beats may go out from the same cycle
    if (aw_cur == null) begin
      vif.awvalid = 0;
      if (aw_gap > 0) aw_gap--;
      else if (aw_queue.size() != 0 && (!keep_limits || writes_open < max_writes)) begin
        t = aw_queue.pop_front();
        aw_cur       = t;
        vif.awvalid  = 1;
        vif.awid     = t.id;
        vif.awaddr   = t.addr;
        vif.awlen    = t.len;
        vif.awsize   = t.size;
        vif.awburst  = t.burst;
        vif.awlock   = t.lock;
        w_queue.push_back(t);
        aw_gap = (gap_max > 0) ? int'($urandom % (gap_max + 1)) : 0;
      end
    end

    // W holds its beat until wready, then may pause before the next one
    if (!(vif.wvalid && !w_accepted)) begin
      if (w_cur == null && w_queue.size() != 0) begin
        w_cur  = w_queue.pop_front();
        w_beat = 0;
      end
      vif.wvalid = 0;
      if (w_gap > 0) begin
        w_gap--;
      end else if (w_cur != null && !w_cur.w_hold) begin
        vif.wvalid = 1;
        vif.wdata  = w_cur.wdata[w_beat];
        vif.wstrb  = w_cur.wstrb[w_beat];
        vif.wlast  = (w_beat == w_cur.wdata.size() - 1);
        w_gap = (gap_max > 0) ? int'($urandom % (gap_max + 1)) : 0;
      end
    end

    if (ar_cur == null) begin
      vif.arvalid = 0;
      if (ar_gap > 0) ar_gap--;
      else if (ar_queue.size() != 0 && (!keep_limits || reads_open < max_reads)) begin
        t = ar_queue.pop_front();
        ar_cur       = t;
        vif.arvalid  = 1;
        vif.arid     = t.id;
        vif.araddr   = t.addr;
        vif.arlen    = t.len;
        vif.arsize   = t.size;
        vif.arburst  = t.burst;
        vif.arlock   = t.lock;
        ar_gap = (gap_max > 0) ? int'($urandom % (gap_max + 1)) : 0;
      end
    end

    vif.bready = ($urandom % 100) < bready_pct;
    vif.rready = ($urandom % 100) < rready_pct;
  endfunction
endclass
