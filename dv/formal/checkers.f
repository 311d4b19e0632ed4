dv/formal/mtr_fifo_order_chk.sv
dv/formal/mtr_cmem_part_chk.sv
dv/formal/mtr_cmem_data_chk.sv
dv/formal/mtr_cmem_bank_chk.sv
dv/formal/mtr_sched_cq_order_chk.sv
dv/formal/mtr_sched_arb_order_chk.sv
dv/formal/mtr_sched_own_chk.sv
dv/formal/mtr_sched_item_chk.sv
dv/formal/mtr_sched_budget_chk.sv
