-f ${SF_ROOT}/rtl/common/common.f
-f ${SF_ROOT}/rtl/sched/sched.f
${SF_ROOT}/formal/maint/sf_formal_maint.sv
