[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
bmc: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2
cover: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2
prep -top mtr_sched

[files]
rtl rtl
dv/formal dv/formal
