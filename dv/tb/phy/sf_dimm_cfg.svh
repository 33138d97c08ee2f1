// Population, PHY latencies and thresholds shared by the PHY and DIMM models
class sf_dimm_cfg;

  // Population, as in the POP register
  bit two_dimms;
  bit two_ranks;
  int bg_log2   = 3;
  int bank_log2 = 2;
  int row_bits  = 16;

  // PHY latencies in controller cycles
  int rd_lat[5]  = '{16, 16, 16, 16, 16};
  int wrdata_lat = 8;

  // Refresh and row hammer
  bit same_bank    = 1;
  int postpone_max = 4;
  int pullin_max   = 4;
  int raa_imt      = 64;
  int raa_mmt      = 192;
  int raa_ref_dec  = 64;
  int window_refs  = 8192;
  int hot_threshold = 512;

  // Cycles from a refresh reaching the DIMM to the refresh-window boundary it makes, for a
  // controller that clears its trackers when the REF retires, ca_window after issue
  int window_delay  = 0;

  // Alert timing in controller cycles: CA-parity rise after the command (1 to 12) and pulse
  // (2 to 12), write-CRC rise after the cycle following the write data (1 to 12) and pulse (1 to 12)
  int ca_alert_delay  = 3;
  int ca_alert_pulse  = 4;
  int crc_alert_delay = 2;
  int crc_alert_pulse = 4;

  // Violations printed per DIMM model; all are counted and kept
  int print_limit = 20;

  function int ranks();
    return (two_dimms ? 2 : 1) * (two_ranks ? 2 : 1);
  endfunction

  function int bank_groups();
    return 1 << bg_log2;
  endfunction

  function int banks();
    return 1 << bank_log2;
  endfunction

  function sf_pkg::pop_cfg_t pop();
    sf_pkg::pop_cfg_t value;
    value.two_dimms = two_dimms;
    value.two_ranks = two_ranks;
    value.bg_log2   = 2'(bg_log2);
    value.bank_log2 = 2'(bank_log2);
    value.row_bits  = 5'(row_bits);
    return value;
  endfunction

endclass
