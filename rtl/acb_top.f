+incdir+rtl/common
rtl/acb_pkg.sv
rtl/common/acb_fifo.sv
rtl/common/acb_fifo_ram.sv
rtl/common/acb_lb_front.sv
rtl/common/acb_credit_counter.sv
rtl/common/acb_credit_return.sv
rtl/common/acb_rr_arb.sv
rtl/common/acb_wrr_arb.sv
rtl/common/acb_find_first.sv
rtl/common/acb_find_first_pipe.sv
rtl/common/acb_onehot_mux.sv
rtl/common/acb_staged_mux.sv
rtl/common/acb_rr_pick_staged.sv
rtl/common/acb_rr_pick.sv
rtl/common/acb_group_pick.sv
rtl/common/acb_rst_sync.sv
rtl/common/acb_count_add.sv
rtl/common/acb_ram_sp.sv
rtl/common/acb_ram_1r1w.sv
rtl/acb_qos.sv
rtl/acb_regs_events.sv
rtl/acb_regs_log.sv
rtl/acb_regs_counters.sv
rtl/acb_regs_checks.sv
rtl/acb_regs.sv
rtl/acb_cnt.sv
rtl/acb_cnt_timer.sv
rtl/acb_odp_route.sv
rtl/acb_odp_out.sv
rtl/acb_odp_rsp_in.sv
rtl/acb_odp_in.sv
rtl/acb_odp_retry.sv
rtl/acb_odp_grant.sv
rtl/acb_odp_ord.sv
rtl/acb_icb.sv
rtl/acb_icb_home.sv
rtl/acb_odp_alloc.sv
rtl/acb_odp_reject.sv
rtl/acb_odp.sv
rtl/acb_fup.sv
rtl/acb_fpk.sv
rtl/acb_sf_bank.sv
rtl/acb_sf_vb.sv
rtl/acb_sf_port.sv
rtl/acb_sf.sv
rtl/acb_seq.sv
rtl/acb_ht_pkg.sv
rtl/acb_ht_alloc.sv
rtl/acb_ht_lb.sv
rtl/acb_ht_hn.sv
rtl/acb_ht_reply.sv
rtl/acb_ht_sched.sv
rtl/acb_ht_entry.sv
rtl/acb_ht.sv
rtl/acb_snp_gather.sv
rtl/acb_snp_hold.sv
rtl/acb_snp_prune.sv
rtl/acb_snp_die.sv
rtl/acb_snp_evict.sv
rtl/acb_snp_sched.sv
rtl/acb_snp.sv
rtl/acb_rt_pkg.sv
rtl/acb_rt_alloc.sv
rtl/acb_rt_buf.sv
rtl/acb_rt_rts.sv
rtl/acb_rt_link.sv
rtl/acb_rt_home.sv
rtl/acb_rt_die.sv
rtl/acb_rt_entry.sv
rtl/acb_rt.sv
rtl/acb_slice.sv
rtl/acb_top.sv
