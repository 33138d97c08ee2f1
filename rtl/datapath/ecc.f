${SF_ROOT}/rtl/datapath/sf_ecc_pkg.sv
${SF_ROOT}/rtl/datapath/sf_ecc_tables_pkg.sv
${SF_ROOT}/rtl/datapath/sf_ecc_enc.sv
${SF_ROOT}/rtl/datapath/sf_ecc_dec.sv
${SF_ROOT}/rtl/datapath/sf_ecc.sv
${SF_ROOT}/rtl/datapath/sf_raim_sum.sv
${SF_ROOT}/rtl/datapath/sf_raim_check.sv
${SF_ROOT}/rtl/datapath/sf_raim_event.sv
${SF_ROOT}/rtl/datapath/sf_raim_slice.sv
${SF_ROOT}/rtl/datapath/sf_raim.sv
