// Random legal parameter set

class sf_param_set;
  int unsigned seed;

  // Drawn values, kept for the printout
  bit    two_dimms;
  bit    two_ranks;
  int    bg_log2;
  int    bank_log2;
  int    row_bits;
  int    page_policy;

  // Largest row address bits a density provides (24 Gb runs as 16, its upper third unused)
  static function int device_row_bits(int density_gb);
    case (density_gb)
      32:      return 17;
      64:      return 18;
      default: return 16;
    endcase
  endfunction

  // Log-uniform draw between low and high, so both ends of a wide field get hit
  static function int log_uniform(int low, int high);
    real span;
    int  value;
    if (high <= low) return low;
    span  = $ln(real'(high) + 1.0) - $ln(real'(low));
    value = int'($floor($exp($ln(real'(low)) + span * real'($urandom % 100001) / 100000.0)));
    if (value < low) value = low;
    if (value > high) value = high;
    return value;
  endfunction

  // Every coordinate bit in use takes a distinct line address bit below log2(lines)
  static function void random_map(sf_ref_map map, pop_cfg_t pop, bit hashing);
    int perm[$];
    int next;
    map_cfg_t cfg;
    map.set_layout(pop, 0);
    for (int i = 0; i < map.line_bits(); i++) perm.push_back(i);
    perm.shuffle();
    cfg  = map.map;
    next = 0;
    cfg.group_sel = MapSelWidth'(perm[next++]);
    for (int i = 0; i < map.rank_bits(); i++) cfg.rank_sel[i] = MapSelWidth'(perm[next++]);
    for (int i = 0; i < int'(pop.bg_log2); i++) cfg.bg_sel[i] = MapSelWidth'(perm[next++]);
    for (int i = 0; i < int'(pop.bank_log2); i++) cfg.bank_sel[i] = MapSelWidth'(perm[next++]);
    for (int i = 0; i < int'(pop.row_bits); i++) cfg.row_sel[i] = MapSelWidth'(perm[next++]);
    for (int i = 0; i < ColWidth; i++) cfg.col_sel[i] = MapSelWidth'(perm[next++]);
    if (next != perm.size()) $fatal(1, "sf_param_set: map uses %0d of %0d bits", next, perm.size());
    if (hashing) begin
      for (int i = 0; i < int'(pop.bg_log2); i++) cfg.bg_xor[i] = RowWidth'($urandom) & map.row_mask();
      for (int i = 0; i < int'(pop.bank_log2); i++) cfg.bank_xor[i] = RowWidth'($urandom) & map.row_mask();
    end
    map.map = cfg;
  endfunction

  // Refresh and row-hammer thresholds over the width of their fields
  static function void random_refresh(sf_tb_env env);
    env.dcfg.same_bank    = $urandom % 2;
    env.dcfg.postpone_max = 1 + int'($urandom % 15);
    env.dcfg.pullin_max   = int'($urandom % 16);
    env.dcfg.raa_imt      = log_uniform(4, 1023);
    env.dcfg.raa_mmt      = env.dcfg.raa_imt + int'($urandom % (1024 - env.dcfg.raa_imt));
    env.dcfg.raa_ref_dec  = log_uniform(1, env.dcfg.raa_imt);
    env.dcfg.hot_threshold = log_uniform(4, 65535);
    env.dcfg.window_refs  = log_uniform(1, 8191);
    env.fw.hot_threshold  = env.dcfg.hot_threshold;
  endfunction

  // PHY latencies within the specification's ranges for the model's alert timing
  static function void random_phy(sf_tb_env env);
    int floor_window;
    env.dcfg.wrdata_lat = 3 + int'($urandom % 14);
    env.fw.rd_lat_max   = 8 + int'($urandom % 33);
    for (int c = 0; c < 5; c++) env.dcfg.rd_lat[c] = 8 + int'($urandom % (env.fw.rd_lat_max - 7));
    floor_window = env.dcfg.wrdata_lat + 1 + env.dcfg.crc_alert_delay;
    if (floor_window < 12) floor_window = 12;
    if (env.dcfg.ca_alert_delay > floor_window) floor_window = env.dcfg.ca_alert_delay;
    env.fw.alert_window = floor_window + int'($urandom % (33 - floor_window));
    env.dcfg.window_delay = env.fw.ca_window;
  endfunction

  // The whole set. Timing registers take the formula's value plus random slack.
  function void draw(sf_tb_env env, int unsigned seed);
    pop_cfg_t pop;
    this.seed = seed;

    env.tm.randomize_legal(int'(seed));
    two_dimms = $urandom % 2;
    two_ranks = $urandom % 2;
    bg_log2   = 1 + int'($urandom % 3);
    bank_log2 = int'($urandom % 3);
    row_bits  = 14 + int'($urandom % (device_row_bits(env.tm.density_gb) - 13));
    env.dcfg.two_dimms = two_dimms;
    env.dcfg.two_ranks = two_ranks;
    env.dcfg.bg_log2   = bg_log2;
    env.dcfg.bank_log2 = bank_log2;
    env.dcfg.row_bits  = row_bits;
    pop = env.dcfg.pop();
    random_map(env.map, pop, $urandom % 2);

    random_refresh(env);
    random_phy(env);
    page_policy = int'($urandom % 3);
    env.fw.page_policy = page_policy;
  endfunction

  function string sprint(sf_tb_env env);
    return $sformatf({"%s; %0d DIMM(s) of %0d rank(s), %0d bank groups of %0d banks, %0d row bits; ",
                      "REFI %0d, %s refresh, postpone %0d, pull-in %0d, RAA IMT %0d MMT %0d DEC %0d, hot row %0d, ",
                      "window %0d; WRDATA_LAT %0d, RD_LAT_MAX %0d, ALERT_WINDOW %0d; page policy %0d"},
                     env.tm.sprint(), two_dimms ? 2 : 1, two_ranks ? 2 : 1, 1 << bg_log2, 1 << bank_log2,
                     row_bits, int'(env.tm.to_regs().refi), env.dcfg.same_bank ? "same-bank" : "all-bank",
                     env.dcfg.postpone_max, env.dcfg.pullin_max, env.dcfg.raa_imt, env.dcfg.raa_mmt,
                     env.dcfg.raa_ref_dec, env.dcfg.hot_threshold, env.dcfg.window_refs, env.dcfg.wrdata_lat,
                     env.fw.rd_lat_max, env.fw.alert_window, page_policy);
  endfunction
endclass
