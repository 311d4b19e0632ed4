[tasks]
bmc
deep
cover

[options]
bmc: mode bmc
bmc: depth 16
deep: mode bmc
deep: depth 20
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc yices
deep: smtbmc yices
cover: smtbmc boolector

[script]
bmc: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2 -G QUEUE_DEPTH=4 -G CQ_DEPTH=4 -G SYMS=2
deep: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_scenario.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2 -G QUEUE_DEPTH=4 -G CQ_DEPTH=4 -G SYMS=2
cover: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_script.sv dv/formal/mtr_sched_scenario.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2 -G QUEUE_DEPTH=4 -G CQ_DEPTH=4 -G SYMS=2
prep -top mtr_sched
cover: memory_map
cover: opt -fast
cover: chformal -remove c:*.c_ul_op c:*.c_ul_ok c:*.c_admm_tile c:*.c_dl_op c:*.c_dl_ok

[files]
rtl rtl
dv/formal dv/formal
