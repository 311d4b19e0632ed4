[tasks]
arb
gap
credit
wait
cover

[options]
arb: mode prove
gap: mode prove
credit: mode bmc
credit: depth 36
wait: mode bmc
wait: depth 28
cover: mode cover
cover: depth 56

[engines]
arb: abc pdr
gap: abc pdr
credit: smtbmc bitwuzla
wait: smtbmc bitwuzla
cover: smtbmc yices

[script]
arb: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_issue_env.sv --top mtr_sched_issue -G ANT=8 -G LAY=4 -G TEN=2
gap: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_issue_env.sv --top mtr_sched_issue -G ANT=8 -G LAY=4 -G TEN=2
credit: read_slang -D FORMAL -D MTR_FV_RESET_ONCE -D MTR_FV_RSV=32'h0200_0020 -f rtl/mtr.f dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_issue_env.sv --top mtr_sched_issue -G ANT=8 -G LAY=4 -G TEN=2
wait: read_slang -D FORMAL -D MTR_FV_RESET_ONCE -D MTR_FV_RSV=32'h0200_0020 -f rtl/mtr.f dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_issue_env.sv --top mtr_sched_issue -G ANT=8 -G LAY=4 -G TEN=2
cover: read_slang -D FORMAL -D MTR_FV_RESET_ONCE -D MTR_FV_RSV=32'h0200_0020 -f rtl/mtr.f dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_item_chk.sv dv/formal/mtr_sched_issue_env.sv --top mtr_sched_issue -G ANT=8 -G LAY=4 -G TEN=2
prep -top mtr_sched_issue
arb: chformal -remove c:*.a_choice_gap c:*.a_raise_found c:*.a_turn_order c:*.a_credit_* c:*.a_round_charge* c:*.a_wait_*
gap: chformal -remove c:*.a_class_flag c:*.a_reserved_first c:*.a_round_in_choice c:*.a_raise_found c:*.a_turn_order c:*.a_credit_* c:*.a_round_charge* c:*.a_wait_*
gap: chformal -assert2assume c:*.a_one_choice c:*.a_choice_ready c:*.a_no_idle
gap: cutpoint mtr_sched_issue/u_turn
credit: chformal -remove c:*.a_choice_gap c:*.a_wait_* c:*.a_item_*
wait: chformal -remove c:*.a_one_choice c:*.a_choice_ready c:*.a_class_flag c:*.a_reserved_first c:*.a_no_idle c:*.a_round_in_choice c:*.a_raise_found c:*.a_turn_order c:*.a_credit_* c:*.a_round_charge* c:*.a_choice_gap
wait: chformal -remove c:*.a_wait_bound c:*.a_item_*
cover: chformal -remove -assert
opt_clean

[files]
rtl rtl
dv/formal dv/formal
