// One AXI transfer as the master sees it

class sf_axi_txn;
  bit          write;
  int          port;
  bit [7:0]    id;
  bit [47:0]   addr;
  bit [7:0]    len;
  bit [2:0]    size;
  bit [1:0]    burst;
  bit          lock;

  // Write beats, and for a legal write the whole line
  bit [1023:0] wdata[$];
  bit [127:0]  wstrb[$];
  bit [2047:0] data;

  // Filled in by the scoreboard at acceptance
  bit          legal;
  bit          in_range;
  bit [39:0]   line;
  bit          group;
  dram_addr_t  dram;

  // Handshake cycles and order of acceptance on the port
  longint      accept_time = -1;
  longint      b_time      = -1;
  longint      first_r_time = -1;
  longint      done_time   = -1;
  longint      wlast_time  = -1;
  int          seq;

  // Waiting in its group for its RD or WR, as the data-bus account sees it
  bit          bus_waiting;

  // Response
  bit [1:0]    resp;
  bit [1:0]    beat_resp[$];
  bit [1023:0] rbeats[$];
  bit [2047:0] rline;

  // Master behaviour
  bit          w_hold;
  bit          done;
  bit          dropped;

  function int beats();
    return int'(len) + 1;
  endfunction

  // Legal transfer of one whole line
  static function sf_axi_txn line_txn(bit write, bit [39:0] line, bit [7:0] id, bit [2047:0] data = '0);
    sf_axi_txn t = new();
    t.write = write;
    t.id    = id;
    t.addr  = {line, 8'h00};
    t.len   = 1;
    t.size  = 7;
    t.burst = ($urandom % 4 == 0) ? 2'd2 : 2'd1;
    t.lock  = ($urandom % 16 == 0);
    t.data  = data;
    if (write) begin
      t.wdata.push_back(data[1023:0]);
      t.wdata.push_back(data[2047:1024]);
      t.wstrb.push_back('1);
      t.wstrb.push_back('1);
    end
    return t;
  endfunction

  // Shapes the specification rejects: 0 len 0, 1 len 3, 2 size 6, 3 FIXED, 4 unaligned INCR,
  // 5 unaligned WRAP, 6 partial strobes (writes only)
  static function sf_axi_txn illegal_txn(bit write, int kind, bit [39:0] line, bit [7:0] id);
    sf_axi_txn t;
    bit [2047:0] data;
    for (int i = 0; i < 64; i++) data[32 * i +: 32] = $urandom;
    if (!write && kind == 6) kind = 0;
    t = line_txn(write, line, id, data);
    t.wdata.delete();
    t.wstrb.delete();
    case (kind)
      0: t.len = 0;
      1: begin
        t.len   = 3;
        t.burst = 1;
        t.addr  = {line[39:1], 9'h000};
      end
      2: t.size = 6;
      3: t.burst = 0;
      4: begin
        t.burst = 1;
        t.addr  = {line[39:4], 4'h0, 8'h80};
      end
      5: begin
        t.burst = 2;
        t.addr  = {line, 8'h80};
      end
      default: ;
    endcase
    if (write) begin
      for (int b = 0; b < t.beats(); b++) begin
        bit [127:0] strobe;
        t.wdata.push_back(b[0] ? data[2047:1024] : data[1023:0]);
        if (t.size == 6) strobe = b[0] ? {64'hffff_ffff_ffff_ffff, 64'h0} : {64'h0, 64'hffff_ffff_ffff_ffff};
        else strobe = '1;
        if (kind == 6 && b == ($urandom % 2)) strobe[$urandom % 128] = 1'b0;
        t.wstrb.push_back(strobe);
      end
      if (kind == 6) begin
        // At least one byte clear on some beat
        if (t.wstrb[0] == '1 && t.wstrb[1] == '1) t.wstrb[1][$urandom % 128] = 1'b0;
      end
    end
    return t;
  endfunction

  function string sprint();
    string kind;
    if (write) kind = "write";
    else kind = "read";
    if (lock) kind = {kind, " exclusive"};
    return $sformatf("%s port %0d id %0h addr %0h len %0d size %0d burst %0d", kind, port, id, addr, len, size,
                     burst);
  endfunction
endclass
