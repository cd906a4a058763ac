-f rtl/vhq_macros.f
rtl/vhq_pkg.sv
rtl/vhq_ram_pkg.sv
rtl/vhq_integ_rebuild_pkg.sv
rtl/vhq_rst_sync.sv
rtl/vhq_secded_enc.sv
rtl/vhq_secded_dec.sv
rtl/vhq_ram_flops.sv
rtl/vhq_ram_array.sv
rtl/vhq_ram_1r1w.sv
rtl/vhq_stamp_pkg.sv
rtl/vhq_shaper_pkg.sv
rtl/vhq_csel_pkg.sv
rtl/vhq_tstamp.sv
rtl/vhq_csel_stamp.sv
rtl/vhq_csel_choose.sv
rtl/vhq_csel_outq.sv
rtl/vhq_csel_shape.sv
rtl/vhq_csel_defer.sv
rtl/vhq_csel.sv
rtl/vhq_dwrr_pkg.sv
rtl/vhq_dwrr_free.sv
rtl/vhq_dwrr_outq.sv
rtl/vhq_dwrr_credit.sv
rtl/vhq_dwrr_plan.sv
rtl/vhq_dwrr_target.sv
rtl/vhq_dwrr_wheel.sv
rtl/vhq_dwrr_park.sv
rtl/vhq_dwrr_report.sv
rtl/vhq_dwrr_refile.sv
rtl/vhq_dwrr_flush.sv
rtl/vhq_dwrr.sv
rtl/vhq_heap_pkg.sv
rtl/vhq_heap_tree.sv
rtl/vhq_heap_free.sv
rtl/vhq_heap_choose.sv
rtl/vhq_heap_transfer.sv
rtl/vhq_heap_report.sv
rtl/vhq_heap.sv
rtl/vhq_mode_route.sv
rtl/vhq_mode_move.sv
rtl/vhq_mode_regs.sv
rtl/vhq_head_merge.sv
rtl/vhq_port_pkg.sv
rtl/vhq_port_select.sv
rtl/vhq_port_pace.sv
rtl/vhq_port_gate.sv
rtl/vhq_port_backlog.sv
rtl/vhq_reconf_charge.sv
rtl/vhq_port_update.sv
rtl/vhq_port_reselect.sv
rtl/vhq_port_recent.sv
rtl/vhq_port_table.sv
rtl/vhq_port_decide.sv
rtl/vhq_port_readout.sv
rtl/vhq_port.sv
rtl/vhq_qtab_fifo.sv
rtl/vhq_qtab_errmux.sv
rtl/vhq_qtab_tracker.sv
rtl/vhq_qtab_store.sv
rtl/vhq_qtab_event.sv
rtl/vhq_qtab_indirect.sv
rtl/vhq_qtab.sv
rtl/vhq_reconf_pkg.sv
rtl/vhq_errlog.sv
rtl/vhq_reconf_ram.sv
rtl/vhq_reconf_flops.sv
rtl/vhq_reconf_seq.sv
rtl/vhq_reconf.sv
rtl/vhq_reconf_bind.sv
rtl/vhq_ind_route.sv
rtl/vhq_csr.sv
rtl/vhq_gate_pkg.sv
rtl/vhq_gate_window.sv
rtl/vhq_gate_resync.sv
rtl/vhq_gate_walk.sv
rtl/vhq_gate_fit.sv
rtl/vhq_gate.sv
rtl/vhq_stats_regs.sv
rtl/vhq_stats.sv
rtl/vhq_integ_pkg.sv
rtl/vhq_integ_count.sv
rtl/vhq_integ_watch.sv
rtl/vhq_integ_scrub.sv
rtl/vhq_integ.sv
rtl/vhq_head_mirror.sv
rtl/vhq_integ_rebuild.sv
rtl/vhq_integ_child.sv
rtl/vhq_integ_loc.sv
rtl/vhq_integ_audit.sv
rtl/vhq_integ_walk.sv
rtl/vhq_integ_repeat.sv
rtl/vhq_shaper_prof.sv
rtl/vhq_shaper_map.sv
rtl/vhq_shaper_early.sv
rtl/vhq_shaper_bucket.sv
rtl/vhq_shaper_wheel.sv
rtl/vhq_shaper.sv
rtl/vhq_top.sv
