// Population and address map shared by the host benches

package tb_host_setup_pkg;
  import sf_pkg::*;

  // One rank of 8 bank groups of 4 banks, 16 row bits
  function automatic pop_cfg_t bench_population();
    pop_cfg_t pop;
    pop           = '0;
    pop.bg_log2   = 2'd3;
    pop.bank_log2 = 2'd2;
    pop.row_bits  = 5'd16;
    return pop;
  endfunction

  // Line address bits from the bottom: group, bank group, column, bank, row, with no hashing
  function automatic map_cfg_t bench_address_map();
    map_cfg_t map;
    map           = '0;
    map.group_sel = 6'd0;
    map.rank_sel  = {6'd32, 6'd31};
    for (int i = 0; i < 3; i++) map.bg_sel[i] = 6'(1 + i);
    for (int i = 0; i < 2; i++) map.bank_sel[i] = 6'(11 + i);
    for (int i = 0; i < 7; i++) map.col_sel[i] = 6'(4 + i);
    for (int i = 0; i < 18; i++) map.row_sel[i] = 6'(13 + i);
    return map;
  endfunction

endpackage
