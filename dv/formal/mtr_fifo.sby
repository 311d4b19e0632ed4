[tasks]
d4w8
d2w8
d16w1

[options]
mode prove

[engines]
abc pdr

[script]
d4w8: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_fifo_order_chk.sv dv/formal/mtr_fifo_fv.sv --top mtr_fifo_fv -G WIDTH=8 -G DEPTH=4
d2w8: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_fifo_order_chk.sv dv/formal/mtr_fifo_fv.sv --top mtr_fifo_fv -G WIDTH=8 -G DEPTH=2
d16w1: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_fifo_order_chk.sv dv/formal/mtr_fifo_fv.sv --top mtr_fifo_fv -G WIDTH=1 -G DEPTH=16
prep -top mtr_fifo_fv

[files]
rtl rtl
dv/formal dv/formal
