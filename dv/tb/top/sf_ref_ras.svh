// Reference model of the RAS policy: faults, marks and channel states to the outcome of a read

typedef enum int {
  OUT_OK     = 0,
  OUT_UE     = 1,
  OUT_EITHER = 2
} sf_outcome_e;

// Decode event of one line read, as the RAS unit counts and logs it
typedef struct {
  chan_result_e result[5];
  int           corr_dev[5];
  bit           multi_dev[5];
  bit           suspect[5];
  bit           rebuilt[5];
  bit           mismatch;
  bit           unblamed;
  bit           ue;
  bit [2047:0]  data;
} sf_ref_event_t;

// Error log entry; dev -1 accepts any device
typedef struct {
  int         kind;
  int         group;
  int         chan;
  int         dev;
  int         source;
  dram_addr_t addr;
} sf_ref_log_t;

class sf_ref_ras;
  sf_ref_code code;

  int       dev_kind   [2][5][10];
  bit [7:0] dev_pattern[2][5][10];
  int       dead_kind  [2][5];
  bit       killed     [5];
  int       mark_count [2][4][5];
  int       mark_dev   [2][4][5][2];

  int       model_wrong;
  int       draws_done;

  // Channel being rebuilt, erased for lines at or above its group's watermark. The test
  // records the watermark as read over APB, so a line below walk_low[g] is certainly below
  // it for a read accepted after that cycle, and one at or above walk_high[g] certainly not.
  int        rebuild_chan = -1;
  bit [31:0] walk_high[2];
  longint    walk_time[2][$];
  bit [31:0] walk_low[2][$];
  int        extra_erase = -1;

  function new(sf_ref_code code);
    this.code = code;
    clear();
  endfunction

  function void clear();
    foreach (dev_kind[g, c, d]) begin
      dev_kind[g][c][d]    = 0;
      dev_pattern[g][c][d] = 0;
    end
    foreach (dead_kind[g, c]) dead_kind[g][c] = 0;
    foreach (killed[c]) killed[c] = 0;
    foreach (mark_count[g, r, c]) mark_count[g][r][c] = 0;
  endfunction

  function bit active();
    foreach (dev_kind[g, c, d]) if (dev_kind[g][c][d] != 0) return 1;
    foreach (dead_kind[g, c]) if (dead_kind[g][c] != 0) return 1;
    foreach (killed[c]) if (killed[c]) return 1;
    foreach (mark_count[g, r, c]) if (mark_count[g][r][c] != 0) return 1;
    return rebuild_chan >= 0;
  endfunction

  function bit random_faults(bit group);
    foreach (dev_kind[g, c, d]) if (g == group && dev_kind[g][c][d] == 4) return 1;
    foreach (dead_kind[g, c]) if (g == group && (dead_kind[g][c] == 1 || dead_kind[g][c] >= 5)) return 1;
    return 0;
  endfunction

  function void set_mark(int group, int rank, int chan, int dev);
    if (mark_count[group][rank][chan] >= 2) return;
    mark_dev[group][rank][chan][mark_count[group][rank][chan]] = dev;
    mark_count[group][rank][chan]++;
  endfunction

  local function bit [639:0] random_burst();
    bit [639:0] burst;
    for (int i = 0; i < 20; i++) burst[32 * i +: 32] = $urandom;
    return burst;
  endfunction

  // Received burst of one channel as the DIMM model returns it
  local function bit [639:0] received(bit [639:0] stored, bit group, int chan, dram_addr_t addr,
                                      output bit missing);
    bit [639:0]  burst;
    bit [639:0]  other[5];
    bit [2047:0] other_line;
    dram_addr_t  other_addr;
    bit [7:0]    pins;

    missing = 0;
    burst   = stored;
    case (dead_kind[group][chan])
      1: burst = random_burst();
      2: burst = '0;
      3: burst = '1;
      4: missing = 1;
      5: begin
        for (int i = 0; i < 64; i++) other_line[32 * i +: 32] = $urandom;
        do other_addr = dram_addr_t'($urandom); while (other_addr == addr);
        code.stripe_bursts(other_line, group, other_addr, other);
        burst = other[chan];
      end
      6: begin
        for (int i = 0; i < 64; i++) other_line[32 * i +: 32] = $urandom;
        other_addr = addr;
        case ($urandom % 4)
          0: other_addr.col[0] ^= 1'b1;
          1: other_addr.bg[0] ^= 1'b1;
          2: other_addr.bank[0] ^= 1'b1;
          default: do other_addr = dram_addr_t'($urandom); while (other_addr == addr);
        endcase
        code.stripe_bursts(other_line, group, other_addr, other);
        burst = other[chan];
      end
      default: ;
    endcase

    // Device faults act on the pins, as in the DIMM model, so their symbol errors rotate with w
    for (int d = 0; d < 10; d++) begin
      if (dev_kind[group][chan][d] == 0) continue;
      for (int w = 0; w < 8; w++) begin
        pins = code.get_pins(burst, w, d);
        case (dev_kind[group][chan][d])
          1: pins ^= dev_pattern[group][chan][d];
          2: pins = 8'h00;
          3: pins = 8'hff;
          4: pins = 8'($urandom);
          5: pins ^= 8'h11;
          default: ;
        endcase
        code.set_pins(burst, w, d, pins);
      end
    end
    return burst;
  endfunction

  // One decode of the stripe under the Decode rules; returns 1 for UE
  function bit decode_once(bit [2047:0] line, bit group, dram_addr_t addr, output bit [2047:0] result);
    bit [639:0]   stored[5];
    bit [639:0]   burst;
    sf_chan_dec_t dec[5];
    sf_chan_cws_t cws[5];
    bit           erased[5];
    bit           missing;
    sf_hash_t     h;
    int           count;
    int           erased_chan;
    int           candidate;
    int           candidates;
    bit           mismatch;
    bit           unmarked[5];
    int           rank;
    sf_cw_t       rebuilt;
    int           differ;

    h    = code.hash(addr);
    rank = int'(addr.rank);
    code.stripe_bursts(line, group, addr, stored);

    // Per-channel decode and suspects
    for (int c = 0; c < 5; c++) begin
      bit [15:0] devs;
      int        ndevs;
      burst = received(stored[c], group, c, addr, missing);
      dec[c] = code.decode_burst(burst, h, c, mark_count[group][rank][c], mark_dev[group][rank][c][0],
                                 mark_dev[group][rank][c][1]);
      devs = '0;
      for (int w = 0; w < 8; w++) if (dec[c].corr[w]) devs[dec[c].corr_dev[w]] = 1'b1;
      ndevs = $countones(devs);
      unmarked[c] = (ndevs != 0);
      erased[c] = killed[c] || c == extra_erase || missing || (dec[c].ue != 0) || (ndevs > 1);
      for (int w = 0; w < 8; w++) cws[c][w] = dec[c].cw[w];
    end

    count = 0;
    erased_chan = 0;
    for (int c = 0; c < 5; c++) begin
      if (erased[c]) begin
        count++;
        erased_chan = c;
      end
    end
    if (count >= 2) return 1;

    if (count == 1) begin
      rebuild(cws, erased_chan);
      result = code.cws_to_line(cws);
      return 0;
    end

    // Cross-check against parity
    mismatch = 0;
    for (int w = 0; w < 8; w++) begin
      sf_cw_t sum;
      sum = '0;
      for (int c = 0; c < 5; c++) sum ^= cws[c][w];
      if (sum != 0) mismatch = 1;
    end
    if (!mismatch) begin
      result = code.cws_to_line(cws);
      return 0;
    end

    candidates = 0;
    candidate  = 0;
    for (int c = 0; c < 5; c++) begin
      if (unmarked[c] || mark_count[group][rank][c] == 2) begin
        candidates++;
        candidate = c;
      end
    end
    if (candidates != 1) return 1;

    if (unmarked[candidate]) begin
      for (int w = 0; w < 8; w++) begin
        rebuilt = '0;
        for (int c = 0; c < 5; c++) if (c != candidate) rebuilt ^= cws[c][w];
        differ = 0;
        for (int d = 0; d < 10; d++) if (rebuilt[d] != cws[candidate][w][d]) differ++;
        if (differ > 3) return 1;
      end
    end
    rebuild(cws, candidate);
    result = code.cws_to_line(cws);
    return 0;
  endfunction

  local function void rebuild(ref sf_chan_cws_t cws[5], input int chan);
    for (int w = 0; w < 8; w++) begin
      sf_cw_t sum;
      sum = '0;
      for (int c = 0; c < 5; c++) if (c != chan) sum ^= cws[c][w];
      cws[chan][w] = sum;
    end
  endfunction

  // Outcome over a few draws of the random faults
  function sf_outcome_e predict(bit [2047:0] line, bit group, dram_addr_t addr);
    int          draws;
    int          ok;
    int          ue;
    bit [2047:0] result;
    draws = random_faults(group) ? 4 : 1;
    ok = 0;
    ue = 0;
    for (int i = 0; i < draws; i++) begin
      if (decode_once(line, group, addr, result)) ue++;
      else if (result == line) ok++;
      else model_wrong++;
    end
    draws_done += draws;
    if (ok == draws) return OUT_OK;
    if (ue == draws) return OUT_UE;
    return OUT_EITHER;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode events, counters and log entries
  // ---------------------------------------------------------------------------

  // Counts the RAS unit should hold, from the events accounted since clear_counts()
  int          chan_ce[5];
  int          chan_ue[5];
  int          line_ce;
  int          line_ue;
  int          unblamed_lines;
  int          mismatch_lines;
  int          dev_ce[2][4][5][10];
  sf_ref_log_t log[$];

  function void clear_counts();
    foreach (chan_ce[c]) begin
      chan_ce[c] = 0;
      chan_ue[c] = 0;
    end
    line_ce        = 0;
    line_ue        = 0;
    unblamed_lines = 0;
    mismatch_lines = 0;
    foreach (dev_ce[g, r, c, d]) dev_ce[g][r][c][d] = 0;
    log.delete();
  endfunction

  local function bit is_marked(bit group, int rank, int chan, int dev);
    for (int i = 0; i < mark_count[group][rank][chan]; i++)
      if (mark_dev[group][rank][chan][i] == dev) return 1;
    return 0;
  endfunction

  // Unmarked devices in which two sets of codewords differ; the one device when there is one, else 15
  local function int differing_device(sf_chan_cws_t a, sf_chan_cws_t b, bit group, int rank, int chan,
                                      output int count);
    bit [9:0] devs;
    int       dev;
    devs = '0;
    for (int w = 0; w < 8; w++)
      for (int d = 0; d < 10; d++)
        if (a[w][d] != b[w][d] && !is_marked(group, rank, chan, d)) devs[d] = 1'b1;
    count = $countones(devs);
    dev   = 15;
    for (int d = 0; d < 10; d++) if (devs[d] && count == 1) dev = d;
    return dev;
  endfunction

  // Decode event of a line whose DIMMs hold the given bursts, under the Decode rules and the
  // Decode event table. Device and dead-channel faults apply on the way out as in predict().
  function sf_ref_event_t decode_event(bit [639:0] stored[5], bit group, dram_addr_t addr);
    sf_ref_event_t ev;
    sf_chan_dec_t  dec;
    sf_chan_cws_t  recv[5];
    sf_chan_cws_t  cws[5];
    bit            erased[5];
    bit            unmarked[5];
    bit            missing;
    bit [639:0]    burst;
    sf_hash_t      h;
    int            rank;
    int            count;
    int            erased_chan;
    int            candidates;
    int            candidate;
    int            differ;
    int            dev;
    sf_cw_t        rebuilt;

    h    = code.hash(addr);
    rank = int'(addr.rank);
    ev.mismatch = 0;
    ev.unblamed = 0;
    ev.ue       = 0;
    ev.data     = '0;

    // Per-channel decode and suspects
    for (int c = 0; c < 5; c++) begin
      bit [9:0] devs;
      ev.result[c]    = CH_OK_CLEAN;
      ev.corr_dev[c]  = 15;
      ev.multi_dev[c] = 0;
      ev.suspect[c]   = 0;
      ev.rebuilt[c]   = 0;
      unmarked[c]     = 0;
      recv[c]         = '0;
      cws[c]          = '0;
      if (killed[c]) begin
        erased[c]    = 1;
        ev.result[c] = CH_ERASED;
        continue;
      end
      burst = received(stored[c], group, c, addr, missing);
      if (missing) begin
        erased[c]    = 1;
        ev.result[c] = CH_MISSING;
        continue;
      end
      recv[c] = code.burst_to_cws(burst);
      code.add_key(recv[c], h, c);
      dec = code.decode_burst(burst, h, c, mark_count[group][rank][c], mark_dev[group][rank][c][0],
                              mark_dev[group][rank][c][1]);
      devs = '0;
      for (int w = 0; w < 8; w++) if (dec.corr[w]) devs[dec.corr_dev[w]] = 1'b1;
      for (int d = 0; d < 10; d++) if (devs[d] && $countones(devs) == 1) ev.corr_dev[c] = d;
      ev.multi_dev[c] = ($countones(devs) > 1);
      unmarked[c]     = (devs != 0);
      ev.suspect[c]   = (dec.ue != 0) || ev.multi_dev[c];
      erased[c]       = ev.suspect[c];
      ev.result[c]    = ev.suspect[c] ? CH_ERASED : (unmarked[c] ? CH_OK_CORR : CH_OK_CLEAN);
      for (int w = 0; w < 8; w++) cws[c][w] = dec.cw[w];
    end

    count       = 0;
    erased_chan = 0;
    for (int c = 0; c < 5; c++) begin
      if (erased[c]) begin
        count++;
        erased_chan = c;
      end
    end
    if (count >= 2) begin
      ev.ue = 1;
      return ev;
    end

    // One channel in E: rebuilt, and a suspect one is compared with what it delivered
    if (count == 1) begin
      rebuild(cws, erased_chan);
      ev.rebuilt[erased_chan] = 1;
      if (ev.suspect[erased_chan])
        ev.corr_dev[erased_chan] = differing_device(cws[erased_chan], recv[erased_chan], group, rank, erased_chan,
                                                    differ);
      else if (ev.result[erased_chan] != CH_MISSING) ev.corr_dev[erased_chan] = 15;
      ev.data = code.cws_to_line(cws);
      return ev;
    end

    // Parity cross-check with E empty
    for (int w = 0; w < 8; w++) begin
      sf_cw_t sum;
      sum = '0;
      for (int c = 0; c < 5; c++) sum ^= cws[c][w];
      if (sum != 0) ev.mismatch = 1;
    end
    if (!ev.mismatch) begin
      ev.data = code.cws_to_line(cws);
      return ev;
    end

    candidates = 0;
    candidate  = 0;
    for (int c = 0; c < 5; c++) begin
      if (unmarked[c] || mark_count[group][rank][c] == 2) begin
        candidates++;
        candidate = c;
      end
    end
    if (candidates != 1) begin
      ev.ue       = 1;
      ev.unblamed = 1;
      return ev;
    end
    if (unmarked[candidate]) begin
      for (int w = 0; w < 8; w++) begin
        rebuilt = '0;
        for (int c = 0; c < 5; c++) if (c != candidate) rebuilt ^= cws[c][w];
        differ = 0;
        for (int d = 0; d < 10; d++) if (rebuilt[d] != cws[candidate][w][d]) differ++;
        if (differ > 3) begin
          ev.ue       = 1;
          ev.unblamed = 1;
          return ev;
        end
      end
    end

    // Blamed channel, reported corrected when it differs in exactly one unmarked device
    begin
      sf_chan_cws_t decoded;
      decoded = cws[candidate];
      rebuild(cws, candidate);
      ev.rebuilt[candidate] = 1;
      dev = differing_device(cws[candidate], decoded, group, rank, candidate, differ);
      ev.corr_dev[candidate] = dev;
      ev.result[candidate]   = (differ == 1) ? CH_OK_CORR : CH_ERASED;
      ev.suspect[candidate]  = (differ > 1);
      ev.data = code.cws_to_line(cws);
    end
    return ev;
  endfunction

  // Device whose bucket the event charges in channel c, or -1
  function int charged_device(sf_ref_event_t ev, int c);
    if (ev.corr_dev[c] >= 10) return -1;
    if (ev.result[c] == CH_OK_CORR) return ev.corr_dev[c];
    if (ev.suspect[c] && ev.rebuilt[c] && !ev.multi_dev[c]) return ev.corr_dev[c];
    return -1;
  endfunction

  // A channel that makes the line noteworthy: an unmarked correction, or in service and erased as
  // suspect or missing
  function bit noteworthy_chan(sf_ref_event_t ev, int c);
    if (ev.result[c] == CH_OK_CORR) return 1;
    return !killed[c] && (ev.suspect[c] || ev.result[c] == CH_MISSING);
  endfunction

  function bit noteworthy(sf_ref_event_t ev);
    if (ev.ue || ev.unblamed) return 1;
    for (int c = 0; c < 5; c++) if (noteworthy_chan(ev, c)) return 1;
    return 0;
  endfunction

  // Counters and the log entry of one decode event; source is the SOURCE value of the reader
  function void account(sf_ref_event_t ev, bit group, dram_addr_t addr, int source);
    sf_ref_log_t entry;
    int          dev;
    for (int c = 0; c < 5; c++) begin
      if (ev.result[c] == CH_OK_CORR) chan_ce[c]++;
      if (ev.suspect[c]) chan_ue[c]++;
      dev = charged_device(ev, c);
      if (dev >= 0) dev_ce[group][addr.rank][c][dev]++;
    end
    if (ev.mismatch) mismatch_lines++;
    if (ev.unblamed) unblamed_lines++;
    if (ev.ue) line_ue++;
    if (!noteworthy(ev)) return;
    if (!ev.ue) line_ce++;

    entry.group  = int'(group);
    entry.source = source;
    entry.addr   = addr;
    if (ev.unblamed) begin
      entry.kind = int'(ERR_MISMATCH);
      entry.chan = 0;
      entry.dev  = 0;
    end else if (ev.ue) begin
      entry.kind = int'(ERR_UE);
      entry.chan = 0;
      entry.dev  = -1;
      for (int c = 4; c >= 0; c--) begin
        if (ev.suspect[c]) begin
          entry.chan = c;
          entry.dev  = ev.corr_dev[c];
        end
      end
    end else begin
      entry.kind = int'(ERR_CE);
      entry.chan = 0;
      entry.dev  = 15;
      for (int c = 4; c >= 0; c--) begin
        if (noteworthy_chan(ev, c)) begin
          entry.chan = c;
          entry.dev  = ev.corr_dev[c];
        end
      end
    end
    log.push_back(entry);
  endfunction

  // Rebuild bookkeeping
  function void rebuild_join(int chan);
    killed[chan] = 0;
    rebuild_chan = chan;
    for (int g = 0; g < 2; g++) begin
      walk_high[g] = '1;
      walk_time[g].delete();
      walk_low[g].delete();
      walk_time[g].push_back(0);
      walk_low[g].push_back(0);
    end
  endfunction

  function void walk_seen(int group, bit [31:0] pos, longint now);
    if (pos <= walk_low[group][$]) return;
    walk_time[group].push_back(now);
    walk_low[group].push_back(pos);
  endfunction

  function void walk_frozen(bit [31:0] pos[2], longint now);
    for (int g = 0; g < 2; g++) begin
      walk_seen(g, pos[g], now);
      walk_high[g] = pos[g];
    end
  endfunction

  function void rebuild_end();
    rebuild_chan = -1;
  endfunction

  // Watermark known to hold for a read accepted in cycle accept
  function bit [31:0] walk_low_at(int group, longint accept);
    bit [31:0] pos;
    pos = 0;
    foreach (walk_time[group][i]) if (walk_time[group][i] <= accept) pos = walk_low[group][i];
    return pos;
  endfunction

  // Outcome of a host read, with the rebuilding channel erased or used as its watermark tag allows
  function sf_outcome_e predict_read(bit [2047:0] line, bit group, dram_addr_t addr, longint accept);
    bit [31:0]   pos;
    sf_outcome_e used;
    sf_outcome_e erased;
    if (rebuild_chan < 0) return predict(line, group, addr);
    pos = 32'(walk_pos(addr));
    used = OUT_EITHER;
    erased = OUT_EITHER;
    if (pos >= walk_low_at(group, accept)) begin
      extra_erase = rebuild_chan;
      erased = predict(line, group, addr);
      extra_erase = -1;
      if (pos >= walk_high[group]) return erased;
    end
    used = predict(line, group, addr);
    if (pos < walk_low_at(group, accept) || used == erased) return used;
    return OUT_EITHER;
  endfunction
endclass
