+incdir+rtl/include
rtl/common/mtr_rst_sync.v
rtl/common/mtr_sram_1rw.v
rtl/common/mtr_sram_1r1w.v
rtl/common/mtr_fifo.v
rtl/common/mtr_cmul.v
