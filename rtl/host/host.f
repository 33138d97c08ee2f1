${SF_ROOT}/rtl/host/sf_host_pkg.sv
${SF_ROOT}/rtl/host/sf_map.sv
${SF_ROOT}/rtl/host/sf_host_free.sv
${SF_ROOT}/rtl/host/sf_host_pick.sv
${SF_ROOT}/rtl/host/sf_host_rd_table.sv
${SF_ROOT}/rtl/host/sf_host_rd_out.sv
${SF_ROOT}/rtl/host/sf_host_rd_port.sv
${SF_ROOT}/rtl/host/sf_host_rd_group.sv
${SF_ROOT}/rtl/host/sf_host_wr_port.sv
${SF_ROOT}/rtl/host/sf_host_wr_group.sv
${SF_ROOT}/rtl/host/sf_host.sv
