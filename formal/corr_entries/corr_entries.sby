[tasks]
entries
configs
cover

[options]
entries: mode bmc
entries: depth 40
configs: mode bmc
configs: depth 25
cover: mode cover
cover: depth 40
timeout 3000

[engines]
smtbmc yices

[script]
read_slang --top bk_corr_entries_formal bk_pkg.sv bk_corr_pkg.sv bk_ram_1r1w.sv bk_code_lane.sv bk_corr_config.sv bk_corr_check.sv bk_corr_apply.sv bk_corr_dump_fifo.sv bk_corr_tables.sv bk_corr_end.sv bk_corr_retire.sv bk_corr_lane.sv bk_corr_entries_formal.sv
prep -top bk_corr_entries_formal
cutpoint w:lane.code_* w:lane.r5_samples_now
cutpoint w:lane.carr_low4 w:lane.rel_inc4 w:lane.slave_phase4 w:lane.carr_high5 w:lane.rel_low5
cutpoint w:lane.r8_wipe_i w:lane.r8_wipe_q w:lane.acc8 w:lane.snap_low7 w:lane.snap_high7 w:lane.snap_high8
memory_map
entries: chformal -assert -remove c:*a_change_has_commit c:*a_pair_together c:*a_pending_from_commit
configs: chformal -assert -remove c:*a_restart_* c:*a_update_*

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_corr_pkg.sv
../../rtl/bk_ram_1r1w.sv
../../rtl/bk_code_lane.sv
../../rtl/bk_corr_config.sv
../../rtl/bk_corr_check.sv
../../rtl/bk_corr_apply.sv
../../rtl/bk_corr_dump_fifo.sv
../../rtl/bk_corr_tables.sv
../../rtl/bk_corr_end.sv
../../rtl/bk_corr_retire.sv
../../rtl/bk_corr_lane.sv
../../formal/corr_entries/bk_corr_entries_formal.sv
