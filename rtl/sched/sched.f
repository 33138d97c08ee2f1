${SF_ROOT}/rtl/sched/sf_sched_pkg.sv
${SF_ROOT}/rtl/sched/sf_sched_queue.sv
${SF_ROOT}/rtl/sched/sf_sched_bank.sv
${SF_ROOT}/rtl/sched/sf_sched_rank.sv
${SF_ROOT}/rtl/sched/sf_sched_hazard.sv
${SF_ROOT}/rtl/sched/sf_sched_level1.sv
${SF_ROOT}/rtl/sched/sf_sched_pick.sv
${SF_ROOT}/rtl/sched/sf_sched_maint.sv
${SF_ROOT}/rtl/sched/sf_sched_mode.sv
${SF_ROOT}/rtl/sched/sf_sched_join.sv
${SF_ROOT}/rtl/sched/sf_sched_sides.sv
${SF_ROOT}/rtl/sched/sf_sched_enq.sv
${SF_ROOT}/rtl/sched/sf_sched_ctrl.sv
${SF_ROOT}/rtl/sched/sf_sched.sv
${SF_ROOT}/rtl/sched/sf_refresh_hot.sv
${SF_ROOT}/rtl/sched/sf_refresh.sv
