${SF_ROOT}/rtl/rebuild/sf_rebuild_player.sv
${SF_ROOT}/rtl/rebuild/sf_rebuild_group.sv
${SF_ROOT}/rtl/rebuild/sf_rebuild_walk.sv
${SF_ROOT}/rtl/rebuild/sf_rebuild_mnt.sv
${SF_ROOT}/rtl/rebuild/sf_rebuild.sv
