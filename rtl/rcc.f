rtl/rcc_pkg.sv
rtl/rcc_tx_pkg.sv
rtl/rcc_grant_pkg.sv
rtl/rcc_ram_sp.sv
rtl/rcc_fifo.sv
rtl/rcc_fifo_dual_push.sv
rtl/rcc_axis_skid.sv
rtl/rcc_lfsr.sv
rtl/rcc_csr_regs.sv
rtl/rcc_csr_count.sv
rtl/rcc_csr_cmd.sv
rtl/rcc_csr.sv
rtl/rcc_ingress_decode.sv
rtl/rcc_ingress_window.sv
rtl/rcc_ingress.sv
rtl/rcc_rate_unit.sv
rtl/rcc_delay_est.sv
rtl/rcc_ctx_wbuf.sv
rtl/rcc_ctx_banks.sv
rtl/rcc_fb_rules.sv
rtl/rcc_fb_rate.sv
rtl/rcc_fb_modify.sv
rtl/rcc_fb_report.sv
rtl/rcc_fb_timer.sv
rtl/rcc_fb_event.sv
rtl/rcc_ctx_store.sv
rtl/rcc_wheel_l0_insert.sv
rtl/rcc_wheel_l0_place.sv
rtl/rcc_wheel_l0_unlink.sv
rtl/rcc_wheel_l0_near.sv
rtl/rcc_wheel_l0.sv
rtl/rcc_wheel_l1_walk.sv
rtl/rcc_wheel_l1.sv
rtl/rcc_ready_list.sv
rtl/rcc_tx_pacer_time.sv
rtl/rcc_tx_pacer.sv
rtl/rcc_tx_credit.sv
rtl/rcc_tx_elig.sv
rtl/rcc_tx_emit.sv
rtl/rcc_tx_pipe.sv
rtl/rcc_dec_queue.sv
rtl/rcc_tx_arbiter.sv
rtl/rcc_grant_merge.sv
rtl/rcc_grant_demand.sv
rtl/rcc_grant_buckets.sv
rtl/rcc_grant_slots.sv
rtl/rcc_grant_sched.sv
rtl/rcc_grant_pacer.sv
rtl/rcc_path_probe.sv
rtl/rcc_path_update.sv
rtl/rcc_path_choose.sv
rtl/rcc_path_sel.sv
rtl/rcc_timer_bank.sv
rtl/rcc_timer_grant.sv
rtl/rcc_timer.sv
rtl/rcc_top.sv
