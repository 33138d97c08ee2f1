// Observation counters of the rebuild walk and the maintenance port, read by hierarchical reference

interface sf_walk_obs_if;
  // Free-running counts per group
  longint walk_cycles     [2];
  longint walk_steps      [2];
  longint blk_tokens      [2];
  longint blk_window      [2];
  longint blk_sched       [2];
  longint mnt_blk_table   [2];
  longint mnt_blk_rd_entry[2];
  longint mnt_blk_wb_wait [2];

  // A gate-level build has no counters inside the block, so they read zero
`ifdef SF_GATE_LEVEL
  `define SF_OBS(path) '0
`else
  `define SF_OBS(path) path
`endif
  for (genvar g = 0; g < 2; g++) begin : g_group
    assign walk_cycles[g] =
        `SF_OBS(tb_top.dut.u_rebuild.u_walk.g_walk[g].u_group.obs_walk_cycles);
    assign walk_steps[g] =
        `SF_OBS(tb_top.dut.u_rebuild.u_walk.g_walk[g].u_group.obs_walk_steps);
    assign blk_tokens[g] =
        `SF_OBS(tb_top.dut.u_rebuild.u_walk.g_walk[g].u_group.obs_blk_tokens);
    assign blk_window[g] =
        `SF_OBS(tb_top.dut.u_rebuild.u_walk.g_walk[g].u_group.obs_blk_window);
    assign blk_sched[g] =
        `SF_OBS(tb_top.dut.u_rebuild.u_walk.g_walk[g].u_group.obs_blk_sched);
    assign mnt_blk_table[g]    = `SF_OBS(tb_top.dut.g_group[g].u_sched.obs_mnt_blk_table);
    assign mnt_blk_rd_entry[g] = `SF_OBS(tb_top.dut.g_group[g].u_sched.obs_mnt_blk_rd_entry);
    assign mnt_blk_wb_wait[g]  = `SF_OBS(tb_top.dut.g_group[g].u_sched.obs_mnt_blk_wb_wait);
  end
  `undef SF_OBS
endinterface
