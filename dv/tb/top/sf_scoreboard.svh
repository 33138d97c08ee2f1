// Scoreboard: every response against a sparse reference memory of lines

class sf_line_state;
  bit          unknown;
  longint      lost_at    = -1;
  longint      lost_until = -1;
  sf_axi_txn   writes[$];
  bit [2047:0] ever[$];
endclass

class sf_scoreboard;
  sf_ref_map  map;
  sf_ref_code code;
  sf_ref_ras  ras;

  sf_line_state lines[bit [39:0]];

  // Replay check of the PHY stream, fed with every answered legal request when present
  sf_replay_check replay;
  sf_axi_txn    open_reads[$];

  int outstanding_reads;
  int outstanding_writes;
  int port_seq[4];

  // Statistics
  int reads_checked;
  int reads_unchecked;
  int reads_ue;
  int writes_done;
  int shape_errors;
  int range_errors;

  // With account_host set, every checked host read also goes to the RAS model's counters and log
  bit account_host;
  int events_unknown;

  // Faults beyond the design: an OKAY read the model finds uncorrectable is listed, not an error
  bit        list_misses;
  sf_axi_txn misses[$];

  function new(sf_ref_map map, sf_ref_code code, sf_ref_ras ras);
    this.map  = map;
    this.code = code;
    this.ras  = ras;
  endfunction

  local function void classify(sf_axi_txn t);
    t.legal = (t.len == 1) && (t.size == 7) && (t.burst == 1 || t.burst == 2) && (t.addr[7:0] == 0);
    if (t.write) foreach (t.wstrb[i]) if (t.wstrb[i] != '1) t.legal = 0;
    if (t.write && t.wstrb.size() != 2) t.legal = 0;
    t.line     = t.addr[47:8];
    t.in_range = map.in_range(t.line);
    map.decode(t.line, t.group, t.dram);
  endfunction

  local function bit [1:0] shape_resp(sf_axi_txn t);
    if (!t.legal) return 2'b10;
    if (!t.in_range) return 2'b11;
    return 2'b00;
  endfunction

  // Write accepted on AW
  function void write_accepted(sf_axi_txn t, longint now);
    t.accept_time = now;
    t.seq         = port_seq[t.port]++;
    classify(t);
    outstanding_writes++;
    if (t.legal && t.in_range) begin
      if (!lines.exists(t.line)) lines[t.line] = new();
      lines[t.line].writes.push_back(t);
      lines[t.line].ever.push_back(t.data);
    end
  endfunction

  function void write_response(sf_axi_txn t, bit [1:0] resp, longint now);
    outstanding_writes--;
    writes_done++;
    t.resp      = resp;
    t.done_time = now;
    if (resp != shape_resp(t))
      sf_tb_report::error($sformatf("B response %0d, expected %0d: %s", resp, shape_resp(t), t.sprint()));
    if (!t.legal) shape_errors++;
    else if (!t.in_range) range_errors++;
    if (t.legal && t.in_range) begin
      if (replay != null && resp == 2'b00) replay.host_write(t);
      if (lines[t.line].lost_at >= 0 && lines[t.line].lost_until < 0) lines[t.line].lost_until = now;
      prune(t.line);
    end
  endfunction

  // A line whose content the test destroyed reads as never written until its next write
  function void make_ue(bit [39:0] line);
    if (!lines.exists(line)) return;
    lines[line].writes.delete();
  endfunction

  // A line that may have been made UE (a poison write-back, say) may read SLVERR until a host
  // write to it has its B
  function void allow_loss(bit [39:0] line, longint now);
    if (!lines.exists(line)) return;
    lines[line].lost_at    = now;
    lines[line].lost_until = -1;
  endfunction

  function bit may_be_lost(bit [39:0] line, longint accept);
    if (!lines.exists(line) || lines[line].lost_at < 0) return 0;
    return lines[line].lost_until < 0 || accept < lines[line].lost_until;
  endfunction

  // Stored bursts of a line that may be lost are not checked
  function bit settled(bit [39:0] line);
    return lines.exists(line) && !(lines[line].lost_at >= 0 && lines[line].lost_until < 0);
  endfunction

  function void read_accepted(sf_axi_txn t, longint now);
    t.accept_time = now;
    t.seq         = port_seq[t.port]++;
    classify(t);
    outstanding_reads++;
    open_reads.push_back(t);
  endfunction

  // W1 was certainly enqueued before W2
  local function bit enqueued_before(sf_axi_txn w1, sf_axi_txn w2);
    if (w1.port == w2.port) return w1.seq < w2.seq;
    return w1.b_time >= 0 && w1.b_time < w2.accept_time;
  endfunction

  // Values a read accepted at accept and answered at answer may return
  function void candidates(bit [39:0] line, longint accept, longint answer, ref sf_axi_txn values[$],
                           output bit base_allowed, output bit base_unknown);
    sf_line_state state;
    bit           superseded;
    values.delete();
    base_allowed = 1;
    base_unknown = 0;
    if (!lines.exists(line)) return;
    state        = lines[line];
    base_unknown = state.unknown;
    foreach (state.writes[i]) begin
      if (state.writes[i].b_time >= 0 && state.writes[i].b_time < accept) base_allowed = 0;
    end
    foreach (state.writes[i]) begin
      sf_axi_txn w;
      w = state.writes[i];
      if (w.accept_time >= answer) continue;
      superseded = 0;
      foreach (state.writes[j]) begin
        sf_axi_txn later;
        later = state.writes[j];
        if (later != w && later.b_time >= 0 && later.b_time < accept && enqueued_before(w, later)) superseded = 1;
      end
      if (!superseded) values.push_back(w);
    end
  endfunction

  function void read_response(sf_axi_txn t, longint now);
    sf_axi_txn   values[$];
    bit          base_allowed;
    bit          base_unknown;
    bit          ok_match;
    bit          data_match;
    bit          ue_allowed;
    sf_outcome_e outcome;

    outstanding_reads--;
    t.done_time = now;
    foreach (open_reads[i]) begin
      if (open_reads[i] == t) begin
        open_reads.delete(i);
        break;
      end
    end

    // Every beat carries the same response
    t.resp = t.beat_resp[0];
    foreach (t.beat_resp[i]) begin
      if (t.beat_resp[i] != t.resp) sf_tb_report::error($sformatf("R responses differ between beats: %s", t.sprint()));
    end

    if (!t.legal || !t.in_range) begin
      if (t.resp != shape_resp(t))
        sf_tb_report::error($sformatf("R response %0d, expected %0d: %s", t.resp, shape_resp(t), t.sprint()));
      foreach (t.rbeats[i])
        if (t.rbeats[i] != 0) sf_tb_report::error($sformatf("R data of a rejected read is not zero: %s", t.sprint()));
      if (!t.legal) shape_errors++;
      else range_errors++;
      return;
    end

    t.rline = {t.rbeats[1], t.rbeats[0]};
    if (replay != null) replay.host_read(t);
    candidates(t.line, t.accept_time, t.first_r_time, values, base_allowed, base_unknown);
    reads_checked++;

    // A line left uncertain by a reset holds one of the values ever written to it, or reads UE
    if (base_allowed && base_unknown) begin
      bit known;
      if (t.resp == 2'b10) return;
      known = 0;
      foreach (lines[t.line].ever[i]) if (lines[t.line].ever[i] == t.rline) known = 1;
      foreach (values[i]) if (values[i].data == t.rline) known = 1;
      if (t.resp != 2'b00 || !known)
        sf_tb_report::error($sformatf("read of a line uncertain after reset returned response %0d with data never written to it: %s",
                                      t.resp, t.sprint()));
      reads_unchecked++;
      return;
    end

    ok_match   = 0;
    data_match = 0;
    ue_allowed = base_allowed || may_be_lost(t.line, t.accept_time);
    foreach (values[i]) begin
      outcome = ras.active() ? ras.predict_read(values[i].data, t.group, t.dram, t.accept_time) : OUT_OK;
      if (outcome != OUT_OK) ue_allowed = 1;
      if (t.rline == values[i].data) begin
        data_match = 1;
        if (outcome != OUT_UE) ok_match = 1;
      end
    end

    if (account_host) account_read(t, values, base_allowed);

    case (t.resp)
      2'b00: begin
        if (list_misses && (!data_match || !ok_match))
          misses.push_back(t);
        else if (!data_match)
          sf_tb_report::error($sformatf("OKAY read with wrong data: %s line %0h, %0d candidate values, never written %0d",
                                        t.sprint(), t.line, values.size(), base_allowed));
        else if (!ok_match)
          sf_tb_report::error($sformatf("OKAY read of a line the model finds uncorrectable: %s", t.sprint()));
      end
      2'b10: begin
        reads_ue++;
        if (!ue_allowed)
          sf_tb_report::error($sformatf("SLVERR read of a correctable line: %s line %0h", t.sprint(), t.line));
      end
      default: sf_tb_report::error($sformatf("R response %0d: %s", t.resp, t.sprint()));
    endcase
  endfunction

  // Decode event of a host read from the value it returned, or the only value it may return
  local function void account_read(sf_axi_txn t, sf_axi_txn values[$], bit base_allowed);
    bit [639:0]    bursts[5];
    sf_ref_event_t ev;
    int            chosen;
    chosen = -1;
    foreach (values[i]) if (t.resp == 2'b00 && values[i].data == t.rline) chosen = i;
    if (chosen < 0 && values.size() == 1 && !base_allowed) chosen = 0;
    if (chosen >= 0) begin
      code.stripe_bursts(values[chosen].data, t.group, t.dram, bursts);
    end else if (values.size() == 0 && base_allowed) begin
      foreach (bursts[c]) bursts[c] = '0;
    end else begin
      events_unknown++;
      return;
    end
    ev = ras.decode_event(bursts, t.group, t.dram);
    ras.account(ev, t.group, t.dram, int'(SRC_HOST));
  endfunction

  // Drop writes that every open and future read must see superseded
  local function void prune(bit [39:0] line);
    sf_line_state state;
    longint       oldest;
    state = lines[line];
    if (state.writes.size() <= 4) return;
    oldest = -1;
    foreach (open_reads[i]) begin
      if (open_reads[i].line == line && (oldest < 0 || open_reads[i].accept_time < oldest))
        oldest = open_reads[i].accept_time;
    end
    for (int i = state.writes.size() - 1; i >= 0; i--) begin
      sf_axi_txn w;
      bit        gone;
      w    = state.writes[i];
      gone = 0;
      foreach (state.writes[j]) begin
        sf_axi_txn later;
        later = state.writes[j];
        if (j != i && later.b_time >= 0 && (oldest < 0 || later.b_time < oldest) && enqueued_before(w, later))
          gone = 1;
      end
      if (gone) state.writes.delete(i);
    end
  endfunction

  // A reset loses every request in flight. Lines written since both groups were last seen idle
  // (last_idle, or -1 when that does not count) are uncertain afterwards.
  function void reset(longint last_idle);
    outstanding_reads  = 0;
    outstanding_writes = 0;
    open_reads.delete();
    foreach (lines[l]) begin
      sf_line_state state;
      bit           recent;
      state  = lines[l];
      recent = (last_idle < 0);
      foreach (state.writes[i])
        if (state.writes[i].accept_time >= last_idle || state.writes[i].b_time < 0) recent = 1;
      if (!recent) continue;
      state.unknown = 1;
      state.writes.delete();
    end
  endfunction

  // Lines whose newest value is settled: every legal write has its B
  function void final_values(bit [39:0] line, ref sf_axi_txn values[$]);
    bit base_allowed;
    bit base_unknown;
    candidates(line, 64'h7fff_ffff_ffff_fff0, 64'h7fff_ffff_ffff_fff0, values, base_allowed, base_unknown);
  endfunction

  function bit empty();
    return outstanding_reads == 0 && outstanding_writes == 0;
  endfunction

  function string summary();
    return $sformatf("%0d reads checked (%0d of lines uncertain after reset), %0d UE, %0d writes, %0d shape and %0d range errors answered",
                     reads_checked, reads_unchecked, reads_ue, writes_done, shape_errors, range_errors);
  endfunction
endclass
