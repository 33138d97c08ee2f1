${SF_ROOT}/rtl/ras/sf_ras_pkg.sv
${SF_ROOT}/rtl/ras/sf_ras_count.sv
${SF_ROOT}/rtl/ras/sf_ras_dev.sv
${SF_ROOT}/rtl/ras/sf_ras_bucket.sv
${SF_ROOT}/rtl/ras/sf_ras_chan.sv
${SF_ROOT}/rtl/ras/sf_ras_state.sv
${SF_ROOT}/rtl/ras/sf_ras_mark.sv
${SF_ROOT}/rtl/ras/sf_ras_log.sv
${SF_ROOT}/rtl/ras/sf_ras_patrol.sv
${SF_ROOT}/rtl/ras/sf_ras_demand.sv
${SF_ROOT}/rtl/ras/sf_ras_scrub.sv
${SF_ROOT}/rtl/ras/sf_ras.sv
