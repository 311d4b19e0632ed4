rtl/checkers/mtr_admm_chk.sv
rtl/checkers/mtr_apply_chk.sv
rtl/checkers/mtr_cmem_chk.sv
rtl/checkers/mtr_csr_chk.sv
rtl/checkers/mtr_demap_chk.sv
rtl/checkers/mtr_dlout_chk.sv
rtl/checkers/mtr_fifo_chk.sv
rtl/checkers/mtr_filt_chk.sv
rtl/checkers/mtr_gram_chk.sv
rtl/checkers/mtr_io_chk.sv
rtl/checkers/mtr_io_dl_chk.sv
rtl/checkers/mtr_ldl_chk.sv
rtl/checkers/mtr_ldl_pivot_chk.sv
rtl/checkers/mtr_sched_chk.sv
rtl/checkers/mtr_sched_arb_chk.sv
rtl/checkers/mtr_sched_cq_chk.sv
rtl/checkers/mtr_sched_start_chk.sv
rtl/checkers/mtr_sched_close_chk.sv
rtl/checkers/mtr_top_chk.sv
