// Smoke bench of sf_host alone, with a fake scheduler and data path per group
`timescale 1ns / 1ps

module tb_host;
  import sf_pkg::*;
  import tb_host_setup_pkg::*;

  localparam int unsigned IdW        = 8;
  localparam int unsigned Lines      = 64;
  localparam int unsigned RandomOps  = 600;
  localparam int unsigned Window     = 2000;
  localparam int unsigned PressureReads = 400;
  localparam int unsigned CapBits    = 29;
  localparam int unsigned SlotReads  = 128;
  localparam int unsigned FairBound  = 2 * NumPorts;
  localparam int unsigned Watchdog   = 50000;
  localparam logic [1:0]  RespOkay   = 2'd0;
  localparam logic [1:0]  RespSlverr = 2'd2;
  localparam logic [1:0]  RespDecerr = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  bit stream_mode = 1'b0;
  bit pressure_mode = 1'b0;
  int sched_rd_pct = 80;
  int sched_wr_pct = 80;

  // Directed phases: per-port read budgets, returns held at the scheduler, stalled R channels
  bit directed_mode = 1'b0;
  bit hold_returns = 1'b0;
  bit fair_check = 1'b0;
  int read_budget[NumPorts] = '{default: 0};
  int read_group[NumPorts] = '{default: 0};
  bit [NumPorts-1:0] rready_low = '0;
  bit [NumPorts-1:0] port_busy;
  longint unsigned last_grant = 0;

  // Reads per group and port at the scheduler, and accepted reads not yet there
  int sched_held[NumGroups][NumPorts];
  int waiting[NumGroups][NumPorts];
  int passed[NumGroups][NumPorts];
  int max_passed[NumPorts] = '{default: 0};

  // Floor and cap as the rule applies them
  function automatic int floor_of(input int port);
    return (int'(host_cfg.rd_floor[port]) > RrbDepth) ? RrbDepth : int'(host_cfg.rd_floor[port]);
  endfunction

  function automatic int limit_of(input int port);
    int cap;
    cap = (int'(host_cfg.rd_cap[port]) > RrbDepth) ? RrbDepth : int'(host_cfg.rd_cap[port]);
    return (cap > floor_of(port)) ? cap : floor_of(port);
  endfunction

  // DUT ports
  logic [NumPorts-1:0]                   awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic [NumPorts-1:0][IdW-1:0]          awid, bid, arid, rid;
  logic [NumPorts-1:0][AxiAddrWidth-1:0] awaddr, araddr;
  logic [NumPorts-1:0][7:0]              awlen, arlen;
  logic [NumPorts-1:0][2:0]              awsize, arsize;
  logic [NumPorts-1:0][1:0]              awburst, arburst, bresp, rresp;
  logic [NumPorts-1:0][AxiDataWidth-1:0] wdata, rdata;
  logic [NumPorts-1:0][AxiDataWidth/8-1:0] wstrb;
  logic [NumPorts-1:0]                   arvalid, arready, rvalid, rready, rlast;

  host_cfg_t host_cfg;
  pop_cfg_t  pop_cfg;
  map_cfg_t  map_cfg;

  logic [NumGroups-1:0]                  rd_req_valid, rd_req_ready, wr_req_valid, wr_req_ready;
  host_rd_req_t [NumGroups-1:0]          rd_req;
  host_wr_req_t [NumGroups-1:0]          wr_req;
  logic [NumGroups-1:0]                  wdb_free_valid, wdb_rd_en, rrb_wr_valid;
  logic [NumGroups-1:0][WdbIdxWidth-1:0] wdb_free_slot, wdb_rd_slot;
  logic [NumGroups-1:0][LineWidth-1:0]   wdb_rd_data, rrb_wr_data;
  rd_ret_meta_t [NumGroups-1:0]          rrb_wr_meta;

  sf_host #(
    .IdWidth (IdW)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .axi_awvalid_i    (awvalid),
    .axi_awready_o    (awready),
    .axi_awid_i       (awid),
    .axi_awaddr_i     (awaddr),
    .axi_awlen_i      (awlen),
    .axi_awsize_i     (awsize),
    .axi_awburst_i    (awburst),
    .axi_awlock_i     ('0),
    .axi_awcache_i    ('0),
    .axi_awprot_i     ('0),
    .axi_awqos_i      ('0),
    .axi_wvalid_i     (wvalid),
    .axi_wready_o     (wready),
    .axi_wdata_i      (wdata),
    .axi_wstrb_i      (wstrb),
    .axi_wlast_i      (wlast),
    .axi_bvalid_o     (bvalid),
    .axi_bready_i     (bready),
    .axi_bid_o        (bid),
    .axi_bresp_o      (bresp),
    .axi_arvalid_i    (arvalid),
    .axi_arready_o    (arready),
    .axi_arid_i       (arid),
    .axi_araddr_i     (araddr),
    .axi_arlen_i      (arlen),
    .axi_arsize_i     (arsize),
    .axi_arburst_i    (arburst),
    .axi_arlock_i     ('0),
    .axi_arcache_i    ('0),
    .axi_arprot_i     ('0),
    .axi_arqos_i      ('0),
    .axi_rvalid_o     (rvalid),
    .axi_rready_i     (rready),
    .axi_rid_o        (rid),
    .axi_rdata_o      (rdata),
    .axi_rresp_o      (rresp),
    .axi_rlast_o      (rlast),
    .host_cfg_i       (host_cfg),
    .pop_cfg_i        (pop_cfg),
    .map_cfg_i        (map_cfg),
    .rd_req_valid_o   (rd_req_valid),
    .rd_req_o         (rd_req),
    .rd_req_ready_i   (rd_req_ready),
    .wr_req_valid_o   (wr_req_valid),
    .wr_req_o         (wr_req),
    .wr_req_ready_i   (wr_req_ready),
    .wdb_free_valid_i (wdb_free_valid),
    .wdb_free_slot_i  (wdb_free_slot),
    .wdb_rd_en_i      (wdb_rd_en),
    .wdb_rd_slot_i    (wdb_rd_slot),
    .wdb_rd_data_o    (wdb_rd_data),
    .rrb_wr_valid_i   (rrb_wr_valid),
    .rrb_wr_meta_i    (rrb_wr_meta),
    .rrb_wr_data_i    (rrb_wr_data)
  );

  // Reference decode of the map programmed below
  function automatic logic [32:0] decode(input logic [LineAddrWidth-1:0] line);
    dram_addr_t a;
    logic       group;
    group  = line[0];
    a.bg   = line[3:1];
    a.col  = line[10:4];
    a.bank = line[12:11];
    a.row  = {2'b00, line[28:13]};
    a.rank = '0;
    for (int i = 0; i < 3; i++) a.bg[i] ^= ^(a.row & map_cfg.bg_xor[i]);
    for (int i = 0; i < 2; i++) a.bank[i] ^= ^(a.row & map_cfg.bank_xor[i]);
    return {group, a};
  endfunction

  function automatic logic [39:0] line_of(input int port, input int index);
    // Spread a port's lines over row, bank, column and both groups
    return 40'(index[0]) | (40'(index[5:1]) << 4) | (40'(port) << 20) | (40'(index[3:2]) << 14);
  endfunction

  bit expect_key[logic [32:0]];
  logic [LineWidth-1:0] dram[logic [32:0]];

  // Fake scheduler and data path per group
  typedef struct {
    host_rd_req_t    req;
    longint unsigned due;
  } pend_rd_t;

  for (genvar g = 0; g < NumGroups; g++) begin : g_sched
    pend_rd_t        reads[$];
    host_wr_req_t    wr_pipe[$];
    int unsigned     frees[$];
    longint unsigned free_due[$];
    logic            rd_en_q1 = 1'b0;
    logic            rd_en_q2 = 1'b0;
    host_wr_req_t    wr_q1;
    host_wr_req_t    wr_q2;

    initial begin
      rd_req_ready[g]   = 1'b0;
      wr_req_ready[g]   = 1'b0;
      wdb_free_valid[g] = 1'b0;
      wdb_free_slot[g]  = '0;
      wdb_rd_en[g]      = 1'b0;
      wdb_rd_slot[g]    = '0;
      rrb_wr_valid[g]   = 1'b0;
      rrb_wr_meta[g]    = '0;
      rrb_wr_data[g]    = '0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          for (int q = 0; q < NumPorts; q++) begin
            sched_held[g][q] = 0;
            waiting[g][q]    = 0;
            passed[g][q]     = 0;
          end
          reads.delete();
          wr_pipe.delete();
          frees.delete();
          free_due.delete();
          rd_en_q1 = 1'b0;
          rd_en_q2 = 1'b0;
          wdb_free_valid[g] <= 1'b0;
          wdb_rd_en[g]      <= 1'b0;
          rrb_wr_valid[g]   <= 1'b0;
          rd_req_ready[g]   <= 1'b0;
          wr_req_ready[g]   <= 1'b0;
        end else begin
          logic [32:0] key;
          // Requests taken at this edge
          if (rd_req_valid[g] && rd_req_ready[g]) begin
            pend_rd_t pr;
            key = {1'(g), rd_req[g].addr};
            if (!expect_key.exists(key)) begin
              $display("ERROR: group %0d: read of unexpected address %h", g, key);
              errors++;
            end
            pr.req = rd_req[g];
            pr.due = cycle + (pressure_mode ? 20 + ($urandom % 200) : stream_mode ? 12
                     : directed_mode ? 12 + ($urandom % 8) : 6 + ($urandom % 40));
            reads.push_back(pr);
            sched_held[g][rd_req[g].port]++;
            waiting[g][rd_req[g].port]--;
            last_grant = cycle;
            if (sched_held[g][rd_req[g].port] > limit_of(rd_req[g].port)) begin
              $display("ERROR: group %0d port %0d: %0d reads at the scheduler, limit %0d", g,
                       rd_req[g].port, sched_held[g][rd_req[g].port], limit_of(rd_req[g].port));
              errors++;
            end
            // Grants that pass over a port with a read waiting
            for (int q = 0; q < NumPorts; q++) begin
              if (q == int'(rd_req[g].port)) begin
                passed[g][q] = 0;
              end else if (waiting[g][q] > 0) begin
                passed[g][q]++;
                if (fair_check && passed[g][q] > max_passed[q]) max_passed[q] = passed[g][q];
              end
            end
          end
          if (wr_req_valid[g] && wr_req_ready[g]) begin
            key = {1'(g), wr_req[g].addr};
            if (!expect_key.exists(key)) begin
              $display("ERROR: group %0d: write of unexpected address %h", g, key);
              errors++;
            end
            wr_pipe.push_back(wr_req[g]);
          end

          // Write data arrives two edges after the read enable
          if (rd_en_q2) begin
            dram[{1'(g), wr_q2.addr}] = wdb_rd_data[g];
            frees.push_back(wr_q2.slot);
            free_due.push_back(cycle + (stream_mode ? 4 : 4 + ($urandom % 30)));
          end
          rd_en_q2 = rd_en_q1;
          wr_q2    = wr_q1;
          rd_en_q1 = 1'b0;
          if (wr_pipe.size() > 0) begin
            wr_q1    = wr_pipe.pop_front();
            rd_en_q1 = 1'b1;
          end
          wdb_rd_en[g]   <= rd_en_q1;
          wdb_rd_slot[g] <= wr_q1.slot;

          // Retire writes
          wdb_free_valid[g] <= 1'b0;
          if (free_due.size() > 0 && free_due[0] <= cycle) begin
            void'(free_due.pop_front());
            wdb_free_valid[g] <= 1'b1;
            wdb_free_slot[g]  <= WdbIdxWidth'(frees.pop_front());
          end

          // Return one due read, oldest due first, so lines come back out of order
          rrb_wr_valid[g] <= 1'b0;
          begin
            int pick;
            pick = -1;
            for (int i = 0; i < reads.size() && !hold_returns; i++) begin
              if (reads[i].due <= cycle && (pick < 0 || reads[i].due < reads[pick].due)) pick = i;
            end
            if (pick >= 0) begin
              pend_rd_t pr;
              pr  = reads[pick];
              key = {1'(g), pr.req.addr};
              reads.delete(pick);
              sched_held[g][pr.req.port]--;
              rrb_wr_valid[g]            <= 1'b1;
              rrb_wr_meta[g].tag.maint   <= 1'b0;
              rrb_wr_meta[g].tag.slot    <= pr.req.slot;
              if (dram.exists(key)) begin
                rrb_wr_data[g]        <= dram[key];
                rrb_wr_meta[g].slverr <= (dram[key][7:0] == 8'hEE);
              end else begin
                rrb_wr_data[g]        <= '0;
                rrb_wr_meta[g].slverr <= 1'b1;
              end
            end
          end

          rd_req_ready[g] <= (($urandom % 100) < sched_rd_pct);
          wr_req_ready[g] <= (($urandom % 100) < sched_wr_pct);
        end
      end
    end
  end

  // AXI masters
  typedef struct {
    int                   line;
    logic [IdW-1:0]       id;
    logic [47:0]          addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [LineWidth-1:0] data;
    bit                   partial;
    logic [1:0]           resp;
  } op_t;

  int checked_lines = 0;
  int resp_seen[4] = '{0, 0, 0, 0};
  int done_ports = 0;
  int stream_done = 0;
  int reset_done = 0;
  bit reset_phase = 1'b0;
  bit reset_seen = 1'b0;
  int pressure_done = 0;
  int max_reads[NumPorts];
  bit stream_stop = 1'b0;
  int r_beats[NumPorts];
  int w_beats[NumPorts];
  int bp_pct = 30;

  for (genvar p = 0; p < NumPorts; p++) begin : g_master
    op_t aw_q[$];
    op_t w_q[$];
    op_t b_exp[$];
    op_t ar_q[$];
    op_t r_exp[256][$];
    int  r_pending = 0;
    int  r_out = 0;
    int  w_out = 0;
    int  pend_w[Lines];
    int  pend_r[Lines];
    bit  written[Lines];
    logic [LineWidth-1:0] model[Lines];
    int  r_beat = 0;

    function automatic logic [LineWidth-1:0] random_line();
      logic [LineWidth-1:0] v;
      for (int i = 0; i < LineWidth / 32; i++) v[i*32+:32] = $urandom;
      return v;
    endfunction

    // Drivers
    initial begin
      awvalid[p] = 1'b0;
      wvalid[p]  = 1'b0;
      arvalid[p] = 1'b0;
      bready[p]  = 1'b0;
      rready[p]  = 1'b0;
      awid[p] = '0; awaddr[p] = '0; awlen[p] = '0; awsize[p] = '0; awburst[p] = '0;
      arid[p] = '0; araddr[p] = '0; arlen[p] = '0; arsize[p] = '0; arburst[p] = '0;
      wdata[p] = '0; wstrb[p] = '0; wlast[p] = 1'b0;
      for (int i = 0; i < Lines; i++) begin
        pend_w[i] = 0;
        pend_r[i] = 0;
        written[i] = 1'b0;
      end
    end

    // AW
    initial begin
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          awvalid[p] <= 1'b0;
          continue;
        end
        if (awvalid[p] && awready[p]) begin
          void'(aw_q.pop_front());
          w_out++;
          if (w_out > int'(PortWriteDepth)) begin
            $display("ERROR: port %0d: more than 64 writes accepted", p);
            errors++;
          end
          awvalid[p] <= 1'b0;
        end
        if ((!awvalid[p] || awready[p]) && aw_q.size() > 0
            && (stream_mode || ($urandom % 100) >= bp_pct)) begin
          awvalid[p] <= 1'b1;
          awid[p]    <= aw_q[0].id;
          awaddr[p]  <= aw_q[0].addr;
          awlen[p]   <= aw_q[0].len;
          awsize[p]  <= aw_q[0].size;
          awburst[p] <= aw_q[0].burst;
        end
      end
    end

    // W
    initial begin
      int beat = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          wvalid[p] <= 1'b0;
          beat = 0;
          continue;
        end
        if (wvalid[p] && wready[p]) begin
          w_beats[p]++;
          if (beat == int'(w_q[0].len)) begin
            void'(w_q.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
          wvalid[p] <= 1'b0;
        end
        if ((!wvalid[p] || wready[p]) && w_q.size() > 0
            && (stream_mode || ($urandom % 100) >= bp_pct)) begin
          wvalid[p] <= 1'b1;
          wdata[p]  <= (beat < 2) ? w_q[0].data[beat*AxiDataWidth+:AxiDataWidth] : '1;
          wstrb[p]  <= (w_q[0].partial && beat == 1) ? {{127{1'b1}}, 1'b0} : '1;
          wlast[p]  <= (beat == int'(w_q[0].len));
        end
      end
    end

    // B
    initial begin
      forever begin
        @(posedge clk);
        if (bvalid[p] && bready[p]) begin
          op_t e;
          if (b_exp.size() == 0) begin
            $display("ERROR: port %0d: B with nothing outstanding", p);
            errors++;
          end else begin
            e = b_exp.pop_front();
            resp_seen[e.resp]++;
            w_out--;
            if (bid[p] != e.id || bresp[p] != e.resp) begin
              $display("ERROR: port %0d: B id %h resp %0d, expected id %h resp %0d", p, bid[p], bresp[p],
                     e.id, e.resp);
              errors++;
            end
            if (e.line >= 0) begin
              if (e.resp == RespOkay) begin
                model[e.line]   = e.data;
                written[e.line] = 1'b1;
              end
              pend_w[e.line]--;
            end
          end
        end
        bready[p] <= stream_mode || (($urandom % 100) >= bp_pct);
      end
    end

    // AR
    initial begin
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          arvalid[p] <= 1'b0;
          continue;
        end
        if (arvalid[p] && arready[p]) begin
          op_t e;
          e = ar_q.pop_front();
          r_exp[e.id].push_back(e);
          if (e.line >= 0) waiting[e.line % 2][p]++;
          r_out++;
          if (r_out > max_reads[p]) max_reads[p] = r_out;
          if (r_out > int'(PortReadDepth)) begin
            $display("ERROR: port %0d: more than 128 reads accepted", p);
            errors++;
          end
          arvalid[p] <= 1'b0;
        end
        if ((!arvalid[p] || arready[p]) && ar_q.size() > 0
            && (stream_mode || ($urandom % 100) >= bp_pct)) begin
          arvalid[p] <= 1'b1;
          arid[p]    <= ar_q[0].id;
          araddr[p]  <= ar_q[0].addr;
          arlen[p]   <= ar_q[0].len;
          arsize[p]  <= ar_q[0].size;
          arburst[p] <= ar_q[0].burst;
        end
      end
    end

    // R, in order per ID
    initial begin
      forever begin
        @(posedge clk);
        if (rvalid[p] && rready[p]) begin
          r_beats[p]++;
          if (r_exp[rid[p]].size() == 0) begin
            $display("ERROR: port %0d: R for id %h with nothing outstanding", p, rid[p]);
            errors++;
          end else begin
            op_t e;
            bit  last;
            e    = r_exp[rid[p]][0];
            last = (r_beat == int'(e.len));
            if (rresp[p] != e.resp || rlast[p] != last) begin
              $display("ERROR: port %0d id %h: resp %0d last %0d, expected %0d %0d (line %0d beat %0d)", p,
                     rid[p], rresp[p], rlast[p], e.resp, last, e.line, r_beat);
              errors++;
            end
            if (e.line >= 0 && rdata[p] != e.data[r_beat*AxiDataWidth+:AxiDataWidth]) begin
              $display("ERROR: port %0d id %h: data mismatch on line %0d beat %0d got %h exp %h cyc %0d",
                       p, rid[p], e.line, r_beat, rdata[p][31:0], e.data[r_beat*AxiDataWidth+:32],
                       cycle);
              for (int i = 0; i < Lines; i++) begin
                if (rdata[p] == model[i][r_beat*AxiDataWidth+:AxiDataWidth])
                  $display("  matches line %0d", i);
              end
              errors++;
            end
            if (last) begin
              if (e.line >= 0) checked_lines++;
              resp_seen[e.resp]++;
              void'(r_exp[rid[p]].pop_front());
              if (e.line >= 0) pend_r[e.line]--;
              r_pending--;
              r_out--;
              r_beat = 0;
            end else begin
              r_beat++;
            end
          end
        end
        rready[p] <= !rready_low[p] && (stream_mode || directed_mode || (($urandom % 100) >= bp_pct));
      end
    end

    // Traffic
    task automatic issue(input int kind, input int line);
      op_t         e;
      logic [39:0] la;
      la        = line_of(p, line);
      e.line    = line;
      e.id      = (pressure_mode || directed_mode) ? '0 : stream_mode ? IdW'(p) : IdW'($urandom % 4);
      e.addr    = {la, 8'h00};
      e.len     = 8'd1;
      e.size    = 3'd7;
      e.burst   = ($urandom % 2) ? 2'd1 : 2'd2;
      e.data    = random_line();
      e.partial = 1'b0;
      e.resp    = RespOkay;
      if (($urandom % 8) == 0 && !stream_mode) e.data[7:0] = 8'hEE;
      case (kind)
        // Legal write
        0: begin
          expect_key[decode(la)] = 1'b1;
          pend_w[line]++;
        end
        // Legal read
        1: begin
          expect_key[decode(la)] = 1'b1;
          e.data = model[line];
          e.resp = (model[line][7:0] == 8'hEE) ? RespSlverr : RespOkay;
          pend_r[line]++;
        end
        // Bad shape write: beats are consumed and memory is untouched
        2: begin
          e.resp = RespSlverr;
          case ($urandom % 5)
            0: e.len = 8'd0;
            1: e.len = 8'd3;
            2: e.size = 3'd6;
            3: e.burst = 2'd0;
            default: e.partial = 1'b1;
          endcase
          pend_w[line]++;
        end
        // Bad shape read
        3: begin
          e.resp = RespSlverr;
          case ($urandom % 4)
            0: e.len = 8'd0;
            1: e.len = 8'd4;
            2: e.size = 3'd5;
            default: e.addr[7:0] = 8'h40;
          endcase
          e.line = -1;
        end
        // Out of capacity write, with a partial strobe now and then, which makes it SLVERR
        4: begin
          e.resp = RespDecerr;
          e.addr = e.addr | (48'd1 << (CapBits + 8 + ($urandom % 8)));
          e.line = -1;
          if (($urandom % 4) == 0) begin
            e.partial = 1'b1;
            e.resp    = RespSlverr;
          end
        end
        // Out of capacity read
        default: begin
          e.resp = RespDecerr;
          e.addr = e.addr | (48'd1 << (CapBits + 8 + ($urandom % 8)));
          e.line = -1;
        end
      endcase
      if (kind == 0 || kind == 2 || kind == 4) begin
        aw_q.push_back(e);
        w_q.push_back(e);
        b_exp.push_back(e);
      end else begin
        r_pending++;
        ar_q.push_back(e);
      end
    endtask

    task automatic fill();
      for (int i = 0; i < Lines; i++) begin
        issue(0, i);
      end
      wait (b_exp.size() == 0);
    endtask

    // Directed reads from the budget, of group read_group[p], or of both groups at NumGroups
    initial begin
      forever begin
        @(posedge clk);
        if (rst_n && !reset_seen && read_budget[p] > 0 && ar_q.size() < 4) begin
          int line;
          line = $urandom % Lines;
          if (read_group[p] < NumGroups) line = 2 * (line / 2) + read_group[p];
          issue(1, line);
          read_budget[p]--;
        end
        port_busy[p] <= (read_budget[p] > 0) || (r_pending > 0);
      end
    end

    // Stops early when a reset clears the queues
    task automatic random_mix(input int ops);
      for (int n = 0; n < ops && !reset_seen; n++) begin
        int kind;
        int line;
        int roll;
        roll = $urandom % 100;
        kind = (roll < 40) ? 1 : (roll < 75) ? 0 : (roll < 82) ? 2 : (roll < 89) ? 3 : (roll < 94)
             ? 4 : 5;
        forever begin
          line = $urandom % Lines;
          if (kind == 1 && written[line] && pend_w[line] == 0) break;
          if (kind != 1 && pend_w[line] == 0 && pend_r[line] == 0) break;
          @(posedge clk);
        end
        if (reset_seen) break;
        issue(kind, line);
        repeat ($urandom % 3) @(posedge clk);
      end
    endtask

    initial begin
      wait (rst_n);
      repeat (20) @(posedge clk);

      fill();
      random_mix(RandomOps);
      wait (b_exp.size() == 0 && r_pending == 0);
      done_ports++;

      // Stream: reads on lines 0 to 31 and writes on 32 to 63, one ID per port
      wait (stream_mode);
      for (int n = 0; !stream_stop; n++) begin
        issue(1, n % 32);
        issue(0, 32 + (n % 32));
        wait (ar_q.size() < 4 && aw_q.size() < 4);
        @(posedge clk);
      end
      wait (b_exp.size() == 0 && r_pending == 0);
      stream_done++;

      // Pressure: one ID on every port, slow out-of-order returns, caps over the slot count
      wait (pressure_mode);
      for (int n = 0; n < PressureReads; n++) begin
        issue(1, $urandom % 32);
        wait (ar_q.size() < 4);
      end
      wait (r_pending == 0);
      pressure_done++;

      // Reset in mid-traffic, then fill and check again
      wait (reset_phase);
      random_mix(100000);
      wait (!reset_seen);
      wait (host_cfg.enable);
      fill();
      random_mix(RandomOps / 2);
      wait (b_exp.size() == 0 && r_pending == 0);
      reset_done++;
    end

    // Everything in flight is lost in a reset
    always @(negedge rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_exp.delete();
      ar_q.delete();
      for (int i = 0; i < 256; i++) r_exp[i].delete();
      r_pending = 0;
      r_out     = 0;
      w_out     = 0;
      r_beat    = 0;
      for (int i = 0; i < Lines; i++) begin
        pend_w[i]  = 0;
        pend_r[i]  = 0;
        written[i] = 1'b0;
      end
    end
  end

  // Directed phases
  task automatic set_slots(input int floors[NumPorts], input int caps[NumPorts]);
    for (int p = 0; p < NumPorts; p++) begin
      host_cfg.rd_floor[p] = 8'(floors[p]);
      host_cfg.rd_cap[p]   = 8'(caps[p]);
    end
  endtask

  // Budgets spent, every AR taken and no grant for a while
  task automatic settle();
    longint unsigned start;
    start = cycle;
    forever begin
      bit quiet;
      @(posedge clk);
      quiet = (cycle > last_grant + 200);
      for (int p = 0; p < NumPorts; p++) quiet &= (read_budget[p] == 0);
      if (quiet) break;
      if (cycle > start + Watchdog) begin
        $display("ERROR: grants did not settle within %0d cycles", Watchdog);
        errors++;
        break;
      end
    end
  endtask

  task automatic wait_idle(input string what);
    longint unsigned start;
    start = cycle;
    while (port_busy != '0) begin
      @(posedge clk);
      if (cycle > start + Watchdog) begin
        $display("ERROR: %s: reads still outstanding after %0d cycles (ports %b)", what, Watchdog,
                 port_busy);
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // With returns held, the reads at the scheduler are the held slots. Every port that still has
  // reads waiting must be blocked by the rule, and expected counts of -1 are free.
  task automatic check_slots(input string what, input int group, input int expected[NumPorts]);
    int free;
    free = RrbDepth;
    for (int p = 0; p < NumPorts; p++) free -= sched_held[group][p];
    $display("%s: held %0d %0d %0d %0d, free %0d", what, sched_held[group][0],
             sched_held[group][1], sched_held[group][2], sched_held[group][3], free);
    if (free < 0) begin
      $display("ERROR: %s: more than %0d slots held", what, RrbDepth);
      errors++;
    end
    for (int p = 0; p < NumPorts; p++) begin
      int held;
      int reserved;
      held     = sched_held[group][p];
      reserved = 0;
      for (int q = 0; q < NumPorts; q++) begin
        if (q != p && sched_held[group][q] < floor_of(q)) reserved += floor_of(q) - sched_held[group][q];
      end
      if (expected[p] >= 0 && held != expected[p]) begin
        $display("ERROR: %s: port %0d holds %0d slots, expected %0d", what, p, held, expected[p]);
        errors++;
      end
      if (held > limit_of(p)) begin
        $display("ERROR: %s: port %0d holds %0d slots over its limit %0d", what, p, held,
                 limit_of(p));
        errors++;
      end
      if (waiting[group][p] > 0 && (held < floor_of(p)
          || (held < limit_of(p) && free > reserved))) begin
        $display("ERROR: %s: port %0d holds %0d with %0d reads waiting, floor %0d limit %0d, free %0d, reserved %0d",
                 what, p, held, waiting[group][p], floor_of(p), limit_of(p), free, reserved);
        errors++;
      end
    end
  endtask

  // Reads of group 0 held at the scheduler: the first ports read, then the others join
  task automatic slot_case(input string what, input int floors[NumPorts], input int caps[NumPorts],
                           input bit [NumPorts-1:0] first, input int expect_first[NumPorts],
                           input int expect_all[NumPorts]);
    set_slots(floors, caps);
    repeat (2) @(posedge clk);
    hold_returns = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      read_group[p] = 0;
      if (first[p]) read_budget[p] = SlotReads;
    end
    settle();
    check_slots({what, ", first ports"}, 0, expect_first);
    for (int p = 0; p < NumPorts; p++) begin
      if (!first[p]) read_budget[p] = SlotReads;
    end
    settle();
    check_slots({what, ", all ports"}, 0, expect_all);
    hold_returns = 1'b0;
    wait_idle(what);
  endtask

  // Configuration and sequence
  initial begin
    longint unsigned start;
    int r_start[NumPorts];
    int w_start[NumPorts];

    host_cfg          = '0;
    host_cfg.rd_floor = '0;
    host_cfg.rd_cap = {8'd6, 8'd3, 8'd16, 8'd40};
    pop_cfg           = bench_population();
    map_cfg           = bench_address_map();
    map_cfg.bg_xor[0]   = 18'h00003;
    map_cfg.bank_xor[1] = 18'h00010;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (awready != '0 || arready != '0 || wready != '0) begin
      $display("ERROR: ready before enable");
      errors++;
    end
    host_cfg.enable = 1'b1;

    wait (done_ports == NumPorts);
    $display("random phase done at cycle %0d, errors %0d", cycle, errors);

    // Stream phase: caps of 32, no backpressure
    stream_mode       = 1'b1;
    sched_rd_pct      = 100;
    sched_wr_pct      = 100;
    host_cfg.rd_floor = '0;
    host_cfg.rd_cap = {4{8'd32}};
    repeat (200) @(posedge clk);
    start = cycle;
    for (int p = 0; p < NumPorts; p++) begin
      r_start[p] = r_beats[p];
      w_start[p] = w_beats[p];
    end
    repeat (Window) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      real r_rate;
      real w_rate;
      r_rate = real'(r_beats[p] - r_start[p]) / real'(cycle - start);
      w_rate = real'(w_beats[p] - w_start[p]) / real'(cycle - start);
      $display("port %0d: R %0.3f beats/cycle, W %0.3f beats/cycle", p, r_rate, w_rate);
      if (r_rate < 0.9 || w_rate < 0.9) begin
        $display("ERROR: port %0d: stream below 0.9 beats per cycle", p);
        errors++;
      end
    end
    stream_stop = 1'b1;
    wait (stream_done == NumPorts);
    $display("stream phase done at cycle %0d, errors %0d", cycle, errors);

    stream_mode       = 1'b0;
    pressure_mode     = 1'b1;
    sched_rd_pct      = 70;
    host_cfg.rd_floor = '0;
    host_cfg.rd_cap = {4{8'd64}};
    wait (pressure_done == NumPorts);
    for (int p = 0; p < NumPorts; p++) begin
      $display("port %0d: at most %0d reads outstanding", p, max_reads[p]);
    end

    // Floors and caps, with returns held so the held slots can be counted
    pressure_mode = 1'b0;
    directed_mode = 1'b1;
    sched_rd_pct  = 100;
    slot_case("reset values, port 0 first", '{16, 16, 16, 16}, '{64, 64, 64, 64}, 4'b0001,
              '{64, 0, 0, 0}, '{64, -1, -1, -1});
    slot_case("reset values, all at once", '{16, 16, 16, 16}, '{64, 64, 64, 64}, 4'b1111,
              '{-1, -1, -1, -1}, '{-1, -1, -1, -1});
    slot_case("unequal, port 1 first", '{40, 8, 0, 24}, '{30, 200, 50, 24}, 4'b0010,
              '{0, 64, 0, 0}, '{40, 64, 0, 24});
    slot_case("unequal, port 2 first", '{40, 8, 0, 24}, '{30, 200, 50, 24}, 4'b0100,
              '{0, 0, 50, 0}, '{40, 14, 50, 24});

    // Ports 0 and 1 hold rready low while ports 2 and 3 stream reads of both groups
    set_slots('{16, 16, 16, 16}, '{64, 64, 64, 64});
    for (int p = 0; p < NumPorts; p++) begin
      read_group[p]  = NumGroups;
      read_budget[p] = (p < 2) ? int'(PortReadDepth) : 1000000;
    end
    rready_low = 4'b0011;
    repeat (Window) @(posedge clk);
    start = cycle;
    for (int p = 0; p < NumPorts; p++) r_start[p] = r_beats[p];
    repeat (Window) @(posedge clk);
    for (int p = 2; p < NumPorts; p++) begin
      real r_rate;
      r_rate = real'(r_beats[p] - r_start[p]) / real'(cycle - start);
      $display("port %0d: R %0.3f beats/cycle beside two stalled ports", p, r_rate);
      if (r_rate < 0.9) begin
        $display("ERROR: port %0d: below 0.9 beats per cycle beside two stalled ports", p);
        errors++;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (r_beats[p] != r_start[p]) begin
        $display("ERROR: port %0d: R beats while rready is low", p);
        errors++;
      end
    end
    read_budget[2] = 0;
    read_budget[3] = 0;
    rready_low = '0;
    wait_idle("stalled R channels");

    // Fairness: every port always has a read for group 0, and no cap binds
    set_slots('{0, 0, 0, 0}, '{128, 128, 128, 128});
    for (int p = 0; p < NumPorts; p++) begin
      read_group[p]  = 0;
      read_budget[p] = 1000000;
    end
    for (int g = 0; g < NumGroups; g++) begin
      for (int p = 0; p < NumPorts; p++) passed[g][p] = 0;
    end
    fair_check = 1'b1;
    repeat (2 * Window) @(posedge clk);
    fair_check = 1'b0;
    for (int p = 0; p < NumPorts; p++) read_budget[p] = 0;
    wait_idle("fairness");
    for (int p = 0; p < NumPorts; p++) begin
      $display("port %0d: at most %0d grants to other ports while a read waited", p, max_passed[p]);
      if (max_passed[p] > int'(FairBound)) begin
        $display("ERROR: port %0d: passed over %0d times, bound %0d", p, max_passed[p], FairBound);
        errors++;
      end
    end
    directed_mode = 1'b0;

    // Reset with traffic in flight, then check that nothing is accepted before ENABLE
    pressure_mode     = 1'b0;
    sched_rd_pct      = 80;
    host_cfg.rd_floor = '0;
    host_cfg.rd_cap = {8'd6, 8'd3, 8'd16, 8'd40};
    reset_phase       = 1'b1;
    repeat (300 + ($urandom % 100)) @(posedge clk);
    reset_seen = 1'b1;
    rst_n <= 1'b0;
    host_cfg.enable = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (awready != '0 || arready != '0 || wready != '0 || rvalid != '0 || bvalid != '0
          || rd_req_valid != '0 || wr_req_valid != '0) begin
        $display("ERROR: port activity after reset before enable");
        errors++;
      end
    end
    reset_seen = 1'b0;
    host_cfg.enable = 1'b1;
    wait (reset_done == NumPorts);
    $display("reset phase done at cycle %0d, errors %0d", cycle, errors);
    repeat (200) @(posedge clk);

    $display("lines checked %0d, responses OKAY %0d SLVERR %0d DECERR %0d", checked_lines,
             resp_seen[0], resp_seen[2], resp_seen[3]);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // A run ends near cycle 21,000, so a run still going at 200,000 has hung
  initial begin
    #400000;
    $display("ERROR: timeout at cycle %0d", cycle);
    $fatal(1, "FAIL: timeout");
  end

endmodule
