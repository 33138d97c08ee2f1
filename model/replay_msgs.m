-- Alert replay against the rebuild watermark, at the level of messages

const
  NUM_HOST_WRITES: 2;
  NUM_HOST_READS:  2;
  NUM_ENTRIES:     NUM_HOST_WRITES + NUM_HOST_READS + 2;
  WALK_READ:       NUM_HOST_WRITES + NUM_HOST_READS;
  WALK_WRITE:      WALK_READ + 1;
  NONE:            NUM_ENTRIES;

  -- Line values: garbage (fails the key), poison (key zero), the value written
  -- before the rebuild, then one version per host write in enqueue order
  GARBAGE:       0;
  POISON:        1;
  INITIAL:       2;
  FIRST_VERSION: 3;
  LAST_VERSION:  FIRST_VERSION + NUM_HOST_WRITES - 1;

  -- Design choices under test. The specification sets both to the first value.
  RELEASE_AT_RETIRE:    true;   -- false lets sf_align release on data arrival
  HOST_WAITS_FOR_MAINT: true;   -- false lets a host write pass a queued walk write
  REPLAYED_WRITES_FIRST: true;  -- false lets a read pass a write that a retry returned
  READ_WAITS_FOR_WRITE: true;   -- false retires a read after the CA window alone
  READS_IN_ORDER:       true;   -- false lets a read retire ahead of an older read

type
  entry_t:     0..NUM_ENTRIES - 1;
  blocker_t:   0..NUM_ENTRIES;
  value_t:     0..LAST_VERSION;
  channel_t:   enum { CH_H, CH_C };
  entry_st_t:  enum { E_IDLE, E_QUEUED, E_ISSUED, E_DONE };
  fault_t:     enum { F_NONE, F_CA, F_CRC };
  count_t:     0..NUM_ENTRIES;

  entry_rec_t: record
    st:       entry_st_t;
    blocker:  blocker_t;                    -- youngest write queued ahead at enqueue
    data:     value_t;                      -- writes: the line they carry
    low:      value_t;                      -- reads: reference value at enqueue
    use_c:    boolean;                      -- reads: channel c used, tagged at issue
    sample:   array [channel_t] of value_t; -- reads: burst each channel returned
    reached:  array [channel_t] of boolean; -- this issue executed on the channel
    covered:  boolean;                      -- issued at or after an unseen fault
    covered_ca: boolean;                    -- issued at or after an unseen CA-parity fault
    answered: boolean;                      -- reads: data has left the aligner
    replayed: boolean;                      -- writes: returned by a retry, not yet reissued
  end;

var
  entries:      array [entry_t] of entry_rec_t;
  memory:       array [channel_t] of value_t;
  reference:    value_t;        -- GARBAGE while no host has written the line
  next_version: value_t;
  last_write:   blocker_t;      -- youngest write enqueued, host or walk
  last_host_write: blocker_t;
  window:       array [count_t] of entry_t;
  window_count: count_t;
  alert_owed:   boolean;
  ca_owed:      boolean;        -- the fault owed is a CA-parity error
  blocked:      array [channel_t] of boolean;
  faults_left:  0..1;
  conflict:     boolean;
  dirty:        boolean;
  dirty_write:  blocker_t;      -- youngest host write that made the walk step dirty
  passed:       boolean;        -- watermark has passed L
  written_before: boolean;

-- Helpers

function is_host_write(e: entry_t): boolean;
begin
  return e < NUM_HOST_WRITES;
end;

function is_host_read(e: entry_t): boolean;
begin
  return e >= NUM_HOST_WRITES & e < WALK_READ;
end;

function is_write(e: entry_t): boolean;
begin
  return is_host_write(e) | e = WALK_WRITE;
end;

function valid_value(v: value_t): boolean;
begin
  return v >= INITIAL;
end;

function queued_write(b: blocker_t): blocker_t;
begin
  if b != NONE then
    if entries[b].st = E_QUEUED | entries[b].st = E_ISSUED then
      return b;
    end;
  end;
  return NONE;
end;

function replay_pending(): boolean;
begin
  for w: entry_t do
    if is_write(w) & entries[w].st = E_QUEUED then
      if entries[w].replayed then
        return true;
      end;
    end;
  end;
  return false;
end;

function blocker_issued(e: entry_t): boolean;
var b: blocker_t;
begin
  b := entries[e].blocker;
  if b = NONE then
    return true;
  end;
  return entries[b].st = E_ISSUED | entries[b].st = E_DONE;
end;

-- The walk read data has come back, so the write-back is decided
function walk_decided(): boolean;
begin
  if entries[WALK_READ].st = E_DONE then
    return true;
  end;
  return entries[WALK_READ].st = E_ISSUED & entries[WALK_READ].answered;
end;

procedure clear_issue(e: entry_t);
begin
  undefine entries[e].use_c;
  undefine entries[e].sample;
  undefine entries[e].reached;
  undefine entries[e].covered;
  undefine entries[e].covered_ca;
end;

procedure idle_entry(e: entry_t);
begin
  undefine entries[e];
  entries[e].st := E_IDLE;
end;

procedure finish(e: entry_t);
begin
  undefine entries[e];
  entries[e].st := E_DONE;
end;

-- Decode of one line from the two bursts, as sf_raim would see it

function decode_value(use_c: boolean; c: value_t; h: value_t): value_t;
begin
  if !use_c then
    if valid_value(h) then return h; end;
    return GARBAGE;
  end;
  if c = h then
    if valid_value(h) then return h; end;
    return GARBAGE;
  end;
  if valid_value(h) & !valid_value(c) then return h; end;
  if valid_value(c) & !valid_value(h) then return c; end;
  -- Two keyed bursts that disagree: parity mismatch with nobody to blame
  return GARBAGE;
end;

-- Messages from the issue stage and the aligner

procedure deliver_read(e: entry_t);
var v: value_t;
    b: blocker_t;
begin
  if entries[e].st != E_ISSUED then
    error "read data for an entry that is not issued";
  end;
  if entries[e].answered then
    error "read answered twice";
  end;
  entries[e].answered := true;

  if e = WALK_READ then
    if !conflict then
      error "walk read data with no conflict entry";
    end;
    if entries[WALK_WRITE].st != E_IDLE then
      error "walk read data after its write-back was decided";
    end;
    v := decode_value(false, entries[e].sample[CH_C], entries[e].sample[CH_H]);
    if v = GARBAGE then
      v := POISON;
    end;
    conflict := false;
    if dirty then
      -- A dropped step completes once the host write that won has retired
      if entries[dirty_write].st = E_DONE then
        passed := true;
      end;
      finish(WALK_WRITE);
    else
      if HOST_WAITS_FOR_MAINT then
        b := queued_write(last_write);
      else
        b := queued_write(last_host_write);
      end;
      entries[WALK_WRITE].st := E_QUEUED;
      entries[WALK_WRITE].replayed := false;
      entries[WALK_WRITE].data := v;
      entries[WALK_WRITE].blocker := b;
      last_write := WALK_WRITE;
    end;
  else
    if entries[e].use_c & entries[e].sample[CH_C] != entries[e].sample[CH_H] then
      error "read used channel c data that the watermark calls valid before it is";
    end;
    v := decode_value(entries[e].use_c, entries[e].sample[CH_C], entries[e].sample[CH_H]);
    if v = GARBAGE then
      if entries[e].low != GARBAGE then
        error "UE returned for a line that hosts have written";
      end;
    else
      if v < entries[e].low then
        error "read returned data older than its acceptance allows";
      end;
      if v > reference then
        error "read returned data that was never written";
      end;
    end;
  end;
end;

procedure retire_at(at: count_t);
var e: entry_t;
begin
  if at >= window_count then
    error "retire outside the replay window";
  end;
  e := window[at];
  for i: count_t do
    if i >= at & i + 1 < window_count then
      window[i] := window[i + 1];
    end;
  end;
  window_count := window_count - 1;
  undefine window[window_count];

  if entries[e].st != E_ISSUED then
    error "retire of an entry that is not issued";
  end;
  if entries[e].covered_ca | (is_write(e) & entries[e].covered) then
    error "retire of a command whose alert has not been seen";
  end;

  if is_write(e) then
    for ch: channel_t do
      if !entries[e].reached[ch] then
        error "write retired although a channel dropped it";
      end;
    end;
    if e = WALK_WRITE then
      passed := true;
    end;
    if is_host_write(e) & e = dirty_write & walk_decided() then
      passed := true;
    end;
    finish(e);
  else
    if RELEASE_AT_RETIRE then
      deliver_read(e);
    end;
    finish(e);
  end;
end;

procedure retry();
var e: entry_t;
begin
  if !alert_owed then
    error "retry with no alert";
  end;
  for i: count_t do
    if i < window_count then
      e := window[i];
      if entries[e].st != E_ISSUED then
        error "replay of an entry that is not issued";
      end;
      entries[e].st := E_QUEUED;
      clear_issue(e);
      if is_write(e) then
        entries[e].replayed := true;
      end;
      undefine window[i];
    end;
  end;
  window_count := 0;
  alert_owed := false;
  ca_owed := false;
  for ch: channel_t do
    blocked[ch] := false;
  end;
end;

-- Requests

ruleset e: entry_t do
  rule "host write enqueue"
    is_host_write(e) & entries[e].st = E_IDLE
  ==>
  begin
    if HOST_WAITS_FOR_MAINT then
      entries[e].blocker := queued_write(last_write);
    else
      entries[e].blocker := queued_write(last_host_write);
    end;
    entries[e].st := E_QUEUED;
    entries[e].replayed := false;
    entries[e].data := next_version;
    reference := next_version;
    if next_version < LAST_VERSION then
      next_version := next_version + 1;
    end;
    last_write := e;
    last_host_write := e;
    if conflict then
      dirty := true;
      dirty_write := e;
    end;
  end;

  rule "host read enqueue"
    is_host_read(e) & entries[e].st = E_IDLE
  ==>
  begin
    entries[e].st := E_QUEUED;
    entries[e].answered := false;
    entries[e].blocker := queued_write(last_write);
    entries[e].low := reference;
  end;
end;

rule "walk read enqueue"
  entries[WALK_READ].st = E_IDLE
==>
begin
  entries[WALK_READ].st := E_QUEUED;
  entries[WALK_READ].answered := false;
  entries[WALK_READ].blocker := queued_write(last_write);
  conflict := true;
  dirty := false;
  dirty_write := NONE;
end;

-- Issue to both channels, with at most one fault in the run

ruleset e: entry_t; fault: fault_t; target: channel_t do
  rule "issue"
    entries[e].st = E_QUEUED & blocker_issued(e)
    & (is_write(e) | !REPLAYED_WRITES_FIRST | !replay_pending())
    & (fault = F_NONE | faults_left > 0)
    & (fault != F_CRC | is_write(e))
    & (fault != F_NONE | target = CH_H)
  ==>
  var reached: boolean;
  begin
    entries[e].st := E_ISSUED;
    entries[e].covered := alert_owed;
    entries[e].covered_ca := ca_owed;
    if is_write(e) then
      entries[e].replayed := false;
    end;
    window[window_count] := e;
    window_count := window_count + 1;

    if fault != F_NONE then
      faults_left := faults_left - 1;
      alert_owed := true;
      entries[e].covered := true;
      if fault = F_CA then
        blocked[target] := true;
        ca_owed := true;
        entries[e].covered_ca := true;
      end;
    end;

    if !is_write(e) then
      entries[e].use_c := e != WALK_READ & passed;
    end;
    for ch: channel_t do
      reached := !blocked[ch] & !(fault = F_CRC & target = ch);
      entries[e].reached[ch] := reached;
      if is_write(e) then
        if reached then
          memory[ch] := entries[e].data;
        end;
      else
        if reached then
          entries[e].sample[ch] := memory[ch];
        else
          entries[e].sample[ch] := GARBAGE;
        end;
      end;
    end;

    -- Release on arrival: the data leaves before the read retires
    if !RELEASE_AT_RETIRE & !is_write(e) then
      deliver_read(e);
    end;
  end;
end;

-- A WR retires after the write-CRC window, so every alert it can cause has been seen. Any
-- other command retires after the CA-parity window, which a write-CRC alert of an older WR can
-- outlast. Writes retire in issue order; reads wait for older writes and older reads.
function can_retire(at: count_t): boolean;
var e: entry_t;
begin
  if at >= window_count then
    return false;
  end;
  e := window[at];
  if is_write(e) then
    if entries[e].covered then
      return false;
    end;
  elsif entries[e].covered_ca then
    return false;
  end;
  for i: count_t do
    if i < at then
      if is_write(window[i]) & (is_write(e) | READ_WAITS_FOR_WRITE) then
        return false;
      end;
      if !is_write(window[i]) & !is_write(e) & READS_IN_ORDER then
        return false;
      end;
    end;
  end;
  return true;
end;

ruleset at: count_t do
  rule "retire"
    can_retire(at)
  ==>
  begin
    retire_at(at);
  end;
end;

rule "alert seen, retry"
  alert_owed
==>
begin
  retry();
end;

-- End of a run: check memory, then start again

function all_done(): boolean;
begin
  for e: entry_t do
    if entries[e].st != E_DONE then
      return false;
    end;
  end;
  return window_count = 0 & !alert_owed;
end;

procedure start(written: boolean);
begin
  for e: entry_t do
    idle_entry(e);
  end;
  written_before := written;
  if written then
    memory[CH_H] := INITIAL;
    reference := INITIAL;
  else
    memory[CH_H] := GARBAGE;
    reference := GARBAGE;
  end;
  memory[CH_C] := GARBAGE;
  next_version := FIRST_VERSION;
  last_write := NONE;
  last_host_write := NONE;
  for i: count_t do
    undefine window[i];
  end;
  window_count := 0;
  alert_owed := false;
  ca_owed := false;
  blocked[CH_H] := false;
  blocked[CH_C] := false;
  faults_left := 1;
  conflict := false;
  dirty := false;
  dirty_write := NONE;
  passed := false;
end;

rule "run complete"
  all_done()
==>
begin
  if !passed then
    error "watermark never passed the line";
  end;
  if reference = GARBAGE then
    if valid_value(memory[CH_H]) then
      error "unwritten line holds valid data";
    end;
  else
    if memory[CH_H] != reference then
      error "memory differs from the reference";
    end;
  end;
  if memory[CH_C] != memory[CH_H] then
    error "rebuilt channel differs after the walk";
  end;
  start(written_before);
end;

ruleset written: boolean do
  startstate "line written before the rebuild or never written"
  begin
    start(written);
  end;
end;

invariant "window holds only issued entries"
  forall i: count_t do
    i < window_count -> entries[window[i]].st = E_ISSUED
  end;

invariant "at most one walk write"
  !(conflict & entries[WALK_WRITE].st != E_IDLE);

liveness "every run can complete"
  all_done();
