[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_cq_env.sv --top mtr_sched_cq
prep -top mtr_sched_cq
chformal -assert2assume c:*.a_contract_*

[files]
rtl rtl
dv/formal dv/formal
