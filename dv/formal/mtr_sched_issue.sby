[tasks]
arb
turn
wait
turn_cover

[options]
arb: mode prove
turn: mode prove
wait: mode prove
wait: depth 4
turn_cover: mode cover
turn_cover: depth 54

[engines]
arb: abc pdr
turn: abc pdr
wait: smtbmc yices
turn_cover: smtbmc yices

[script]
read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_sched_arb_order_chk.sv dv/formal/mtr_sched_issue_env.sv --top mtr_sched_issue -G ANT=8 -G LAY=4 -G TEN=2
prep -top mtr_sched_issue
arb: chformal -remove c:*.a_wait_split c:*.a_wait_bound c:*.a_turn_bound
turn: chformal -remove c:*.a_one_choice c:*.a_choice_ready c:*.a_class_flag c:*.a_reserved_first c:*.a_round_robin c:*.a_passed_over c:*.a_wait_split c:*.a_wait_bound
wait: chformal -assert2assume c:*.a_one_choice c:*.a_choice_ready c:*.a_class_flag c:*.a_reserved_first c:*.a_round_robin c:*.a_passed_over c:*.a_turn_bound

[files]
rtl rtl
dv/formal dv/formal
