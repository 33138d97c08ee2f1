${SF_ROOT}/rtl/issue/sf_issue_pkg.sv
${SF_ROOT}/rtl/issue/sf_issue_wrdata.sv
${SF_ROOT}/rtl/issue/sf_issue_replay.sv
${SF_ROOT}/rtl/issue/sf_issue_read_order.sv
${SF_ROOT}/rtl/issue/sf_issue_retry.sv
${SF_ROOT}/rtl/issue/sf_issue.sv
${SF_ROOT}/rtl/issue/sf_issue_power.sv
