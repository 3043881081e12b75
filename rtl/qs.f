rtl/pkg/qs_pkg.sv
rtl/host/qs_host_pkg.sv
rtl/subch/qs_sch_pkg.sv
rtl/qos/qs_qos_pkg.sv
rtl/subch/qs_te_pkg.sv
rtl/subch/qs_ip_pkg.sv
rtl/ecc/qs_ecc_tables_pkg.sv
rtl/ecc/qs_ecc_pkg.sv
rtl/ras/qs_ras_pkg.sv
rtl/common/qs_reset_sync.sv
rtl/common/qs_ram_1r1w.sv
rtl/common/qs_fifo.sv
rtl/common/qs_rr_arb.sv
rtl/host/qs_host_amap.sv
rtl/host/qs_host_split.sv
rtl/host/qs_host_bresp.sv
rtl/host/qs_host_wbuf.sv
rtl/host/qs_host_port.sv
rtl/ret/qs_read_return.sv
rtl/qos/qs_qos_bucket.sv
rtl/qos/qs_qos_admit.sv
rtl/ras/qs_ras_dev.sv
rtl/ras/qs_ras_mark.sv
rtl/ras/qs_ras_wb.sv
rtl/ras/qs_ras_scrub.sv
rtl/ras/qs_ras.sv
rtl/regs/qs_regs.sv
rtl/subch/qs_cmd_queue.sv
rtl/subch/qs_sch_prio_pick.sv
rtl/subch/qs_sch_group_pick.sv
rtl/subch/qs_sch_drain_copy.sv
rtl/subch/qs_scheduler.sv
rtl/subch/qs_te_cfg.sv
rtl/subch/qs_te_timer.sv
rtl/subch/qs_te_bank.sv
rtl/subch/qs_te_group.sv
rtl/subch/qs_te_rank.sv
rtl/subch/qs_timing_engine.sv
rtl/subch/qs_rh_raa.sv
rtl/subch/qs_rh_tracker.sv
rtl/subch/qs_rh_allowance.sv
rtl/subch/qs_rh_bill.sv
rtl/subch/qs_rh_row_bill.sv
rtl/subch/qs_il_pick.sv
rtl/subch/qs_il_maint.sv
rtl/subch/qs_il_stage2.sv
rtl/subch/qs_issue_loop.sv
rtl/subch/qs_refresh_rh.sv
rtl/subch/qs_ip_rank.sv
rtl/subch/qs_init_power.sv
rtl/subch/qs_phy_if.sv
rtl/ecc/qs_ecc_enc.sv
rtl/ecc/qs_ecc_syn.sv
rtl/ecc/qs_ecc_bm.sv
rtl/ecc/qs_ecc_chien.sv
rtl/ecc/qs_ecc_dec.sv
rtl/ecc/qs_ecc_erase.sv
rtl/ecc/qs_ecc_wr.sv
rtl/ecc/qs_ecc_rd.sv
rtl/ecc/qs_ecc.sv
rtl/subch/qs_subchannel.sv
rtl/top/qs_ddrc.sv
