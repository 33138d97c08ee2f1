// Refresh owed per group and rank, rebuilt from the REFs on one channel's row slots

class sf_refresh_watch;
  int     postpone_max;
  int     refi;
  int     banks;
  longint enable_time = -1;

  // Refreshes sent per group, rank and bank index (a REFab counts for every index)
  int     sent[2][4][4];

  // Owed just before each refresh of a rank, and how often the limit was reached
  int     owed_max[2];
  int     at_limit[2];
  int     over_limit;
  int     refreshes[2];
  longint last_limit[2][4];

  function new(int postpone_max, int refi, int banks);
    this.postpone_max = postpone_max;
    this.refi         = refi;
    this.banks        = banks;
    foreach (last_limit[g, r]) last_limit[g][r] = -1;
  endfunction

  // Refreshes due since CTRL.ENABLE. The APB write lands a cycle or two before the driver
  // returns, so a refresh within a few cycles of an interval boundary is not judged.
  function bit settled(longint now);
    longint phase;
    phase = (now - enable_time) % refi;
    return phase > 4 && phase < refi - 4;
  endfunction

  local function void count(int group, int rank, int index, longint now);
    int owed;
    owed = int'((now - enable_time) / refi) - sent[group][rank][index];
    sent[group][rank][index]++;
    if (!settled(now)) return;
    if (owed > owed_max[group]) owed_max[group] = owed;
    if (owed > postpone_max) over_limit++;

    // One refresh at the limit counts once, however many bank indexes it spans
    if (owed == postpone_max && now - last_limit[group][rank] > refi / 2) begin
      at_limit[group]++;
      last_limit[group][rank] = now;
    end
  endfunction

  // Owed of a rank now, counting a set as sent once its last bank index has gone out
  function int owed_now(int group, int rank, longint now);
    int fewest;
    fewest = sent[group][rank][0];
    for (int b = 1; b < banks; b++) if (sent[group][rank][b] < fewest) fewest = sent[group][rank][b];
    return int'((now - enable_time) / refi) - fewest;
  endfunction

  function void sample(int group, phy_row_t row, longint now);
    if (enable_time < 0) return;
    case (row.op)
      ROW_REFAB: begin
        refreshes[group]++;
        for (int b = 0; b < banks; b++) count(group, int'(row.rank), b, now);
      end
      ROW_REFSB: begin
        if (int'(row.bank) == 0) refreshes[group]++;
        count(group, int'(row.rank), int'(row.bank), now);
      end
      default: ;
    endcase
  endfunction

  function string summary();
    return $sformatf("%0d and %0d refreshes, most owed before a refresh %0d and %0d, POSTPONE_MAX reached %0d and %0d times",
                     refreshes[0], refreshes[1], owed_max[0], owed_max[1], at_limit[0], at_limit[1]);
  endfunction
endclass
