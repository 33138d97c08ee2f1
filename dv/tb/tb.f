-f ${SF_ROOT}/rtl/sf_top.f
-f ${SF_ROOT}/dv/tb/phy/phy.f
+incdir+${SF_ROOT}/dv/tb/top
${SF_ROOT}/dv/tb/top/sf_tb_if.sv
${SF_ROOT}/dv/tb/top/sf_walk_obs_if.sv
${SF_ROOT}/dv/tb/top/sf_tb_pkg.sv
${SF_ROOT}/dv/tb/top/tb_top.sv
