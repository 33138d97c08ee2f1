+incdir+${SF_ROOT}/rtl/common
${SF_ROOT}/rtl/pkg/sf_pkg.sv
${SF_ROOT}/rtl/datapath/sf_ecc_pkg.sv
${SF_ROOT}/rtl/datapath/sf_ecc_tables_pkg.sv
${SF_ROOT}/rtl/datapath/sf_ecc_enc.sv
${SF_ROOT}/rtl/datapath/sf_ecc_dec.sv
${SF_ROOT}/formal/ecc/sf_formal_ecc.sv
${SF_ROOT}/formal/ecc/sf_formal_key.sv
