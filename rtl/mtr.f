+incdir+rtl/include
+incdir+rtl/common
rtl/common/mtr_cmul.v
rtl/common/mtr_fifo.v
rtl/common/mtr_recip.v
rtl/common/mtr_rsqrt.v
rtl/common/mtr_rst_sync.v
rtl/common/mtr_sram_1r1w.v
rtl/common/mtr_sram_1rw.v
rtl/admm/mtr_admm.v
rtl/admm/mtr_admm_bank.v
rtl/admm/mtr_admm_box.v
rtl/admm/mtr_admm_drain.v
rtl/admm/mtr_admm_issue.v
rtl/admm/mtr_admm_penalty.v
rtl/admm/mtr_admm_queue.v
rtl/admm/mtr_admm_wb.v
rtl/apply/mtr_apply.v
rtl/apply/mtr_apply_tile.v
rtl/apply/mtr_apply_pf.v
rtl/apply/mtr_apply_out.v
rtl/cmem/mtr_cmem.v
rtl/cmem/mtr_cmem_banks.v
rtl/csr/mtr_csr.v
rtl/csr/mtr_csr_check.v
rtl/csr/mtr_csr_host.v
rtl/csr/mtr_csr_log.v
rtl/csr/mtr_csr_page.v
rtl/demap/mtr_demap.v
rtl/demap/mtr_demap_layer.v
rtl/demap/mtr_demap_param.v
rtl/dlout/mtr_dlout.v
rtl/dlout/mtr_dlout_gain.v
rtl/dlout/mtr_dlout_lane.v
rtl/dlout/mtr_dlout_out.v
rtl/dlout/mtr_dlout_power.v
rtl/dlout/mtr_dlout_round.v
rtl/filt/mtr_filt.v
rtl/filt/mtr_filt_inv.v
rtl/filt/mtr_filt_intf.v
rtl/filt/mtr_filt_out.v
rtl/filt/mtr_filt_prod.v
rtl/filt/mtr_filt_gain.v
rtl/filt/mtr_filt_quant.v
rtl/filt/mtr_filt_var.v
rtl/filt/mtr_filt_side.v
rtl/gram/mtr_gram.v
rtl/gram/mtr_gram_norm.v
rtl/gram/mtr_gram_rank.v
rtl/gram/mtr_gram_zf.v
rtl/io/mtr_io.v
rtl/io/mtr_io_dlpkt.v
rtl/io/mtr_io_dlq.v
rtl/io/mtr_io_egress.v
rtl/io/mtr_io_ingress.v
rtl/io/mtr_io_out.v
rtl/io/mtr_io_pack.v
rtl/ldl/mtr_ldl.v
rtl/ldl/mtr_ldl_pivot.v
rtl/ldl/mtr_ldl_scale.v
rtl/sched/mtr_sched.v
rtl/sched/mtr_sched_admit.v
rtl/sched/mtr_sched_budget.v
rtl/sched/mtr_sched_cq.v
rtl/sched/mtr_sched_issue.v
rtl/sched/mtr_sched_rr.v
rtl/sched/mtr_sched_turn.v
rtl/sched/mtr_sched_ten.v
rtl/sched/mtr_sched_head.v
rtl/sched/mtr_sched_jobs.v
rtl/sched/mtr_sched_time.v
rtl/sched/mtr_sched_ul.v
rtl/sched/mtr_sched_req.v
rtl/sched/mtr_sched_ev.v
rtl/mtr_top.v
