[tasks]
bmc
deep_est
deep_ops
cover_est
cover_ops

[options]
bmc: mode bmc
bmc: depth 16
deep_est: mode bmc
deep_est: depth 24
deep_ops: mode bmc
deep_ops: depth 48
cover_est: mode cover
cover_est: depth 32
cover_ops: mode cover
cover_ops: depth 48
cover_ops: skip 30
cover_est: vcd off
cover_ops: vcd off

[engines]
smtbmc yices

[script]
bmc: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_budget_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2 -G QUEUE_DEPTH=4 -G CQ_DEPTH=4 -G SYMS=2
deep_est: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_budget_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=2 -G FLOW=0
deep_ops: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_budget_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=1 -G FLOW=1
cover_est: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_budget_chk.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=2 -G FLOW=0
cover_ops: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_env.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_fv.sv --top mtr_sched_fv -G QUEUE_DEPTH=2 -G CQ_DEPTH=2 -G SYMS=1 -G FLOW=1 -G PIN=1
bmc: prep -top mtr_sched
deep_est: prep -top mtr_sched_fv
deep_ops: prep -top mtr_sched_fv
cover_est: prep -top mtr_sched_fv
cover_ops: prep -top mtr_sched_fv
deep_est: memory_map
deep_ops: memory_map
cover_est: memory_map
cover_ops: memory_map
deep_est: opt -fast
deep_ops: opt -fast
cover_est: opt -fast
cover_ops: opt -fast
cover_est: chformal -remove c:*.c_ul_op c:*.c_ul_ok c:*.c_admm_tile c:*.c_dl_op c:*.c_dl_ok
cover_ops: chformal -remove c:*.c_admit c:*.c_abort c:*.c_est_ok c:*.c_ul_open c:*.c_dl_open

[files]
rtl rtl
dv/formal dv/formal
