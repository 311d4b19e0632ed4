[tasks]
bmc
deep_est
deep_ul
deep_dl
cover_est
cover_ul
cover_dl

[options]
bmc: mode bmc
bmc: depth 16
deep_est: mode bmc
deep_est: depth 24
deep_ul: mode bmc
deep_ul: depth 48
deep_dl: mode bmc
deep_dl: depth 48
cover_est: mode cover
cover_est: depth 24
cover_ul: mode cover
cover_ul: depth 48
cover_ul: skip 30
cover_dl: mode cover
cover_dl: depth 48
cover_dl: skip 30
cover_est: vcd off
cover_ul: vcd off
cover_dl: vcd off

[engines]
smtbmc yices

[script]
bmc: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2 -G QUEUE_DEPTH=4 -G CQ_DEPTH=4 -G SYMS=2
deep_est: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=2 -G FLOW=0
deep_ul: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=1 -G FLOW=1
deep_dl: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=1 -G FLOW=2
cover_est: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=2 -G FLOW=0
cover_ul: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=1 -G FLOW=1 -G PIN=1
cover_dl: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=1 -G FLOW=2 -G PIN=1
bmc: prep -top mtr_sched
deep_est: prep -top mtr_sched_fv
deep_ul: prep -top mtr_sched_fv
deep_dl: prep -top mtr_sched_fv
cover_est: prep -top mtr_sched_fv
cover_ul: prep -top mtr_sched_fv
cover_dl: prep -top mtr_sched_fv
deep_est: memory_map
deep_ul: memory_map
deep_dl: memory_map
cover_est: memory_map
cover_ul: memory_map
cover_dl: memory_map
deep_est: opt -fast
deep_ul: opt -fast
deep_dl: opt -fast
cover_est: opt -fast
cover_ul: opt -fast
cover_dl: opt -fast
cover_est: chformal -remove c:*.c_ul_op c:*.c_ul_ok c:*.c_admm_tile c:*.c_dl_op c:*.c_dl_ok
cover_ul: chformal -remove c:*.c_admit c:*.c_abort c:*.c_est_ok c:*.c_ul_open c:*.c_dl_open c:*.c_dl_op c:*.c_dl_ok
cover_dl: chformal -remove c:*.c_admit c:*.c_abort c:*.c_est_ok c:*.c_ul_open c:*.c_dl_open c:*.c_ul_op c:*.c_ul_ok c:*.c_admm_tile

[files]
rtl rtl
dv/formal dv/formal
