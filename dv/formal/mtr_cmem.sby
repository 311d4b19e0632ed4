[tasks]
partition
banks
bases
data
cover

[options]
partition: mode prove
partition: depth 4
banks: mode prove
bases: mode prove
bases: depth 3
data: mode bmc
data: depth 8
cover: mode cover
cover: depth 12

[engines]
partition: smtbmc yices
banks: abc pdr
bases: smtbmc yices
data: smtbmc boolector
cover: smtbmc yices

[script]
partition: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_part_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv
banks: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_bank_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv
bases: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_bank_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv
data: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_data_chk.sv dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv -G ANT=4 -G LAY=2
cover: read_slang -D FORMAL -f rtl/mtr.f dv/formal/mtr_cmem_fv.sv --top mtr_cmem_fv
banks: hierarchy -top mtr_cmem_fv
banks: cutpoint mtr_sram_1rw
bases: hierarchy -top mtr_cmem_fv
bases: cutpoint mtr_sram_1rw
prep -top mtr_cmem_fv
banks: chformal -remove c:*.a_claim_base c:*.a_bind_base
bases: chformal -remove c:*.a_claim_ok c:*.a_claim_bank c:*.a_bind_ok c:*.a_bind_bank c:*.a_claim_unowned c:*.a_bind_ready_only c:*.a_claim_bind_apart

[files]
rtl rtl
dv/formal dv/formal
