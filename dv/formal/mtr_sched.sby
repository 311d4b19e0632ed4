[tasks]
bmc
bmc_commit
bmc_apart
cover

[options]
bmc: mode bmc
bmc: depth 20
bmc_commit: mode bmc
bmc_commit: depth 16
bmc_apart: mode bmc
bmc_apart: depth 16
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
bmc_commit: read_slang -D MTR_FV_NO_RESET_AT_COMMIT -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2
bmc_apart: read_slang -D MTR_FV_NO_RESET_AT_COMMIT -D MTR_FV_NO_RESET_IN_ACTIVATION -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2
bmc: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cq_order_chk.sv dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_own_chk.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2
cover: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_cover.sv dv/formal/mtr_sched_env.sv --top mtr_sched -G ANT=8 -G LAY=4 -G TEN=2
prep -top mtr_sched

[files]
rtl rtl
dv/formal dv/formal
