[tasks]
partition
banks
data

[options]
partition: mode prove
partition: depth 4
banks: mode prove
data: mode bmc
data: depth 8

[engines]
partition: smtbmc yices
banks: abc pdr
data: smtbmc boolector

[script]
partition: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_part_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv
banks: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_bank_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv
data: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_data_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv -G ANT=4 -G LAY=2
banks: hierarchy -top mtr_cmem_fv
banks: cutpoint mtr_sram_1rw
prep -top mtr_cmem_fv

[files]
rtl rtl
dv/formal dv/formal
