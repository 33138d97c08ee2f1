-- Issue pipeline of one group, cycle by cycle, with replay, retry and kill

const
  ALERT_WINDOW: 4;     -- write-CRC window, WR retirement
  CA_WINDOW:    1;     -- CA-parity window, every other command
  RETRY_LIMIT:  2;
  RAA_MAX:      2;     -- RAA.MMT; REF subtracts all of it
  REPLAY_DEPTH: 2 * (ALERT_WINDOW + 1);

  -- Design choices under test. The specification sets all of them to true.
  WAIT_FROM_LAST_COMMAND: true;   -- false counts step 1 from the stop
  REDUCE_AT_RETIRE:       true;   -- false applies REF reductions at issue
  STUCK_KILL_ALWAYS:      true;   -- false keeps a stuck channel when another is killed
  REPLAYED_WRITES_FIRST:  true;   -- false lets a read pass a write that a retry returned
  READ_WAITS_FOR_WRITE:   true;   -- false retires a read issued after an unretired WR at CA_WINDOW
  READS_IN_ORDER:         true;   -- false lets a read retire ahead of an older read

type
  channel_t:  0..1;
  entry_t:    enum { W, R, O };
  opt_entry_t: enum { W_ENT, R_ENT, O_ENT, NO_ENT };
  entry_st_t: enum { E_ABSENT, E_PENDING, E_PICKED, E_ISSUED, E_DONE };
  row_cmd_t:  enum { ROW_NOP, ROW_ACT, ROW_REF, ROW_PREAB };
  kind_t:     enum { K_ACT, K_REF, K_COL };
  retry_st_t: enum { RS_RUN, RS_WAIT, RS_RETURN, RS_PREAB };
  sample_t:   enum { S_OLD, S_NEW, S_NONE };
  fault_t:    enum { F_NONE, F_CA, F_CRC };
  scenario_t: enum { SC_TRANSIENT, SC_STUCK, SC_STUCK_SECOND };
  age_t:      0..ALERT_WINDOW;
  slot_t:     0..REPLAY_DEPTH - 1;
  count_t:    0..REPLAY_DEPTH;
  raa_t:      0..RAA_MAX + 2;

  replay_rec_t: record
    kind:  kind_t;
    entry: entry_t;           -- column commands only
    age:   age_t;
  end;

  dimm_t: record
    open:    boolean;
    line:    sample_t;        -- S_OLD or S_NEW
    raa:     raa_t;
    blocked: boolean;         -- CA-parity block until the pulse ends
    rise:    0..ALERT_WINDOW; -- cycles until the alert rises
    pulse:   0..3;            -- alert cycles left, 0 when no alert is owed
    stuck:   boolean;
  end;

var
  entry_st:   array [entry_t] of entry_st_t;
  sample:     array [entry_t] of array [channel_t] of sample_t;  -- reads' bursts
  w_reached:  array [channel_t] of boolean;    -- W's last issue executed there
  w_replayed: boolean;                         -- W returned by a retry, not reissued

  -- Scheduler
  stage1:     opt_entry_t;
  s2_col:     opt_entry_t;
  s2_row:     row_cmd_t;
  bank_open:  boolean;
  raa:        raa_t;
  ref_owed:   0..2;
  ref_flight: boolean;                          -- a REF has issued and not retired
  ref_reached: array [channel_t] of boolean;

  -- Issue stage and PHY
  phy_col:    opt_entry_t;
  phy_row:    row_cmd_t;
  replay:     array [slot_t] of replay_rec_t;
  replay_count: count_t;
  retry_st:   retry_st_t;
  quiet:      0..ALERT_WINDOW;
  retries:    array [channel_t] of 0..RETRY_LIMIT;
  killed:     array [channel_t] of boolean;
  faults_left: 0..1;

  dimm:       array [channel_t] of dimm_t;

-- Helpers

function alert_seen(ch: channel_t): boolean;
begin
  if killed[ch] then
    return false;
  end;
  return dimm[ch].stuck | (dimm[ch].pulse > 0 & dimm[ch].rise = 0);
end;

function any_alert(): boolean;
begin
  return exists ch: channel_t do alert_seen(ch) end;
end;

function as_opt(e: entry_t): opt_entry_t;
begin
  if e = W then return W_ENT; end;
  if e = R then return R_ENT; end;
  return O_ENT;
end;

function as_entry(o: opt_entry_t): entry_t;
begin
  if o = W_ENT then return W; end;
  if o = R_ENT then return R; end;
  return O;
end;

function can_pick(e: entry_t): boolean;
begin
  if entry_st[e] != E_PENDING then
    return false;
  end;
  if e != W & REPLAYED_WRITES_FIRST & w_replayed then
    return false;
  end;
  if e = R then
    return entry_st[W] = E_ISSUED | entry_st[W] = E_DONE;
  end;
  return true;
end;

function none_pickable(): boolean;
begin
  return forall e: entry_t do !can_pick(e) end;
end;

procedure push(kind: kind_t; e: entry_t);
begin
  if replay_count = REPLAY_DEPTH then
    error "replay buffer overflow";
  end;
  replay[replay_count].kind := kind;
  if kind = K_COL then
    replay[replay_count].entry := e;
  end;
  replay[replay_count].age := 0;
  replay_count := replay_count + 1;
end;

procedure drop_at(at: slot_t);
begin
  for i: slot_t do
    if i >= at & i + 1 < replay_count then
      replay[i] := replay[i + 1];
    end;
  end;
  replay_count := replay_count - 1;
  undefine replay[replay_count];
end;

function is_read_rec(i: slot_t): boolean;
begin
  return replay[i].kind = K_COL & replay[i].entry != W;
end;

-- A command retires once its window has passed; a read also waits for every older WR (all
-- commands here are to one line) and for every older read
function may_retire(at: slot_t): boolean;
begin
  if replay[at].kind = K_COL & replay[at].entry = W then
    return replay[at].age >= ALERT_WINDOW;
  end;
  if replay[at].age < CA_WINDOW then
    return false;
  end;
  if is_read_rec(at) then
    for i: slot_t do
      if i < at then
        if READ_WAITS_FOR_WRITE & replay[i].kind = K_COL & replay[i].entry = W then
          return false;
        end;
        if READS_IN_ORDER & is_read_rec(i) then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- DIMM side: one command on one channel

procedure dimm_row(ch: channel_t; cmd: row_cmd_t);
begin
  switch cmd
  case ROW_ACT:
    if dimm[ch].open then
      error "ACT to an open bank";
    end;
    dimm[ch].open := true;
    dimm[ch].raa := dimm[ch].raa + 1;
    if dimm[ch].raa > RAA_MAX then
      error "RAA count passed its maximum";
    end;
  case ROW_REF:
    if dimm[ch].open then
      error "REF to an open bank";
    end;
    dimm[ch].raa := 0;
    ref_reached[ch] := true;
  case ROW_PREAB:
    dimm[ch].open := false;
  else
  end;
end;

procedure dimm_col(ch: channel_t; e: entry_t; crc_error: boolean);
begin
  if !dimm[ch].open then
    error "column command to a closed bank";
  end;
  dimm[ch].open := false;
  if e = W then
    if !crc_error then
      dimm[ch].line := S_NEW;
    end;
    w_reached[ch] := !crc_error;
  else
    sample[e][ch] := dimm[ch].line;
  end;
end;

-- Retry step 3: return every command in the window to its source

procedure return_window();
var e: entry_t;
begin
  for i: slot_t do
    if i < replay_count then
      switch replay[i].kind
      case K_COL:
        e := replay[i].entry;
        if entry_st[e] != E_ISSUED then
          error "returned command belongs to an entry that is not issued";
        end;
        entry_st[e] := E_PENDING;
        if e = W then
          undefine w_reached;
          w_replayed := true;
        else
          undefine sample[e];
        end;
      case K_REF:
        if !ref_flight then
          error "returned REF that is not in flight";
        end;
        ref_owed := ref_owed + 1;
        ref_flight := false;
        undefine ref_reached;
      case K_ACT:
      end;
      undefine replay[i];
    end;
  end;
  replay_count := 0;
end;

procedure retire_at(at: slot_t);
var e: entry_t;
begin
  switch replay[at].kind
  case K_COL:
    e := replay[at].entry;
    if entry_st[e] != E_ISSUED then
      error "retire of an entry that is not issued";
    end;
    for ch: channel_t do
      if !killed[ch] then
        if e = W then
          if !w_reached[ch] then
            error "write retired although a channel dropped it";
          end;
        elsif e = R then
          if sample[e][ch] != S_NEW then
            error "read released with stale or missing data";
          end;
        else
          if sample[e][ch] = S_NONE then
            error "read released with missing data";
          end;
          for other: channel_t do
            if !killed[other] & sample[e][other] != sample[e][ch] then
              error "read released a torn stripe";
            end;
          end;
        end;
      end;
    end;
    entry_st[e] := E_DONE;
    if e = W then
      undefine w_reached;
    else
      undefine sample[e];
    end;
  case K_REF:
    if !ref_flight then
      error "retire of a REF that is not in flight";
    end;
    for ch: channel_t do
      if !killed[ch] & !ref_reached[ch] then
        error "REF retired although a channel dropped it";
      end;
    end;
    if REDUCE_AT_RETIRE then
      raa := 0;
    end;
    ref_flight := false;
    undefine ref_reached;
  case K_ACT:
  end;
  drop_at(at);
end;

-- One clock cycle

ruleset fault: fault_t; target: channel_t; delay: 1..ALERT_WINDOW; width: 1..3;
        choice: entry_t; arrive: boolean; postpone: boolean do
  rule "cycle"
    (can_pick(choice) | (none_pickable() & choice = W))
    & (!arrive | entry_st[R] = E_ABSENT)
    & (!postpone | (ref_owed > 0 & raa < RAA_MAX))
    & ((fault = F_NONE & target = 0 & delay = 1 & width = 1)
    | (fault != F_NONE & faults_left > 0 & !killed[target]
       & (phy_row != ROW_NOP | phy_col != NO_ENT)
       & (fault != F_CRC | phy_col = W_ENT)
       & (fault != F_CA | (width >= 2 & delay <= CA_WINDOW))))
  ==>
  var stop: boolean;
      ended: boolean;
      cmd_on_phy: boolean;
      at: count_t;
  begin
    -- DIMMs execute this cycle's PHY slots
    cmd_on_phy := phy_row != ROW_NOP | phy_col != NO_ENT;
    if fault != F_NONE then
      faults_left := 0;
      dimm[target].rise := delay;
      dimm[target].pulse := width;
      if fault = F_CA then
        dimm[target].blocked := true;
        dimm[target].open := false;
      end;
    end;
    for ch: channel_t do
      if !killed[ch] & !dimm[ch].blocked then
        dimm_row(ch, phy_row);
        if phy_col != NO_ENT then
          dimm_col(ch, as_entry(phy_col), fault = F_CRC & target = ch);
        end;
      else
        if phy_col = W_ENT then
          w_reached[ch] := false;
        elsif phy_col != NO_ENT then
          sample[as_entry(phy_col)][ch] := S_NONE;
        end;
        if phy_row = ROW_REF then
          ref_reached[ch] := false;
        end;
      end;
    end;

    -- Commands enter the replay buffer, older ones age
    for i: slot_t do
      if i < replay_count & replay[i].age < ALERT_WINDOW then
        replay[i].age := replay[i].age + 1;
      end;
    end;
    if phy_row = ROW_ACT then push(K_ACT, W); end;
    if phy_row = ROW_REF then push(K_REF, W); end;
    if phy_col != NO_ENT then push(K_COL, as_entry(phy_col)); end;

    -- Retry state machine and retirement
    stop := false;
    switch retry_st
    case RS_RUN:
      if any_alert() then
        retry_st := RS_WAIT;
        quiet := 0;
        stop := true;
      else
        -- Oldest first, so a read can retire in the cycle of the WR it waited for
        at := 0;
        while at < replay_count do
          if may_retire(at) then
            retire_at(at);
          else
            at := at + 1;
          end;
        end;
      end;
    case RS_WAIT:
      stop := true;
      if cmd_on_phy & WAIT_FROM_LAST_COMMAND then
        quiet := 0;
      elsif quiet < ALERT_WINDOW then
        quiet := quiet + 1;
      end;
      if quiet = ALERT_WINDOW then
        retry_st := RS_RETURN;
      end;
    case RS_RETURN:
      stop := true;
      return_window();
      bank_open := false;
      retry_st := RS_PREAB;
    case RS_PREAB:
      -- Retry ends here: count stuck alerts, kill at the limit
      ended := true;
      for ch: channel_t do
        if alert_seen(ch) then
          if retries[ch] + 1 >= RETRY_LIMIT then
            if STUCK_KILL_ALWAYS | !(exists other: channel_t do other != ch & killed[other] end) then
              killed[ch] := true;
              retries[ch] := 0;
            end;
          else
            retries[ch] := retries[ch] + 1;
          end;
        else
          retries[ch] := 0;
        end;
      end;
      if any_alert() then
        retry_st := RS_WAIT;
        quiet := 0;
        stop := true;
      else
        retry_st := RS_RUN;
      end;
    end;

    -- Scheduler: stage 2 becomes the PHY slots, stage 1 feeds stage 2
    phy_col := s2_col;
    phy_row := s2_row;
    s2_col := NO_ENT;
    s2_row := ROW_NOP;
    if retry_st = RS_PREAB then
      s2_row := ROW_PREAB;
    end;
    if stop then
      if stage1 != NO_ENT then
        entry_st[as_entry(stage1)] := E_PENDING;
        stage1 := NO_ENT;
      end;
    elsif retry_st = RS_RUN | retry_st = RS_PREAB then
      if stage1 != NO_ENT & bank_open then
        s2_col := stage1;
        entry_st[as_entry(stage1)] := E_ISSUED;
        if stage1 = W_ENT then
          w_replayed := false;
        end;
        stage1 := NO_ENT;
        bank_open := false;
      end;
      if s2_row = ROW_NOP & !bank_open then
        if (ref_owed > 0 | raa >= RAA_MAX) & !ref_flight & s2_col = NO_ENT & !postpone then
          s2_row := ROW_REF;
          ref_flight := true;
          if ref_owed > 0 then
            ref_owed := ref_owed - 1;
          end;
          if !REDUCE_AT_RETIRE then
            raa := 0;
          end;
        elsif stage1 != NO_ENT & raa < RAA_MAX & (!ref_flight | !REDUCE_AT_RETIRE) then
          s2_row := ROW_ACT;
          bank_open := true;
          raa := raa + 1;
        end;
      end;
      if stage1 = NO_ENT & can_pick(choice) then
        stage1 := as_opt(choice);
        entry_st[choice] := E_PICKED;
      end;
    end;

    -- Host arrival
    if arrive then
      entry_st[R] := E_PENDING;
    end;

    -- Alert pulses and CA blocks advance
    for ch: channel_t do
      if dimm[ch].pulse > 0 then
        if dimm[ch].rise > 0 then
          dimm[ch].rise := dimm[ch].rise - 1;
        else
          dimm[ch].pulse := dimm[ch].pulse - 1;
          if dimm[ch].pulse = 0 then
            dimm[ch].blocked := false;
          end;
        end;
      end;
    end;
  end;
end;

-- End of a run

function run_done(): boolean;
begin
  return entry_st[W] = E_DONE & entry_st[R] = E_DONE & entry_st[O] = E_DONE
         & ref_owed = 0
         & !ref_flight & replay_count = 0 & retry_st = RS_RUN
         & phy_row = ROW_NOP & s2_row = ROW_NOP;
end;

procedure start(scenario: scenario_t);
begin
  entry_st[W] := E_PENDING;
  entry_st[R] := E_ABSENT;
  entry_st[O] := E_PENDING;
  undefine sample;
  undefine w_reached;
  w_replayed := false;
  stage1 := NO_ENT;
  s2_col := NO_ENT;
  s2_row := ROW_NOP;
  bank_open := false;
  raa := 0;
  ref_owed := 1;
  ref_flight := false;
  undefine ref_reached;
  phy_col := NO_ENT;
  phy_row := ROW_NOP;
  undefine replay;
  replay_count := 0;
  retry_st := RS_RUN;
  quiet := 0;
  for ch: channel_t do
    retries[ch] := 0;
    killed[ch] := false;
    dimm[ch].open := false;
    dimm[ch].line := S_OLD;
    dimm[ch].raa := 0;
    dimm[ch].blocked := false;
    dimm[ch].rise := 0;
    dimm[ch].pulse := 0;
    dimm[ch].stuck := false;
  end;
  faults_left := 0;
  switch scenario
  case SC_TRANSIENT:
    faults_left := 1;
  case SC_STUCK:
    dimm[1].stuck := true;
  case SC_STUCK_SECOND:
    killed[0] := true;
    dimm[1].stuck := true;
  end;
end;

rule "run complete"
  run_done()
==>
begin
  for ch: channel_t do
    if !killed[ch] & dimm[ch].line != S_NEW then
      error "memory differs from the reference";
    end;
  end;
  start(SC_TRANSIENT);
end;

ruleset scenario: scenario_t do
  startstate "scenario"
  begin
    start(scenario);
  end;
end;

invariant "a stuck alert is masked by a kill"
  forall ch: channel_t do
    dimm[ch].stuck & retry_st = RS_RUN & phy_row = ROW_NOP & s2_row = ROW_NOP
      & entry_st[W] = E_DONE & entry_st[R] = E_DONE & entry_st[O] = E_DONE -> killed[ch]
  end;

liveness "every run can complete"
  run_done();
