UNIT_TESTS += test-mtr_sram

MTR_SRAM_TB := dv/unit/mtr_sram/tb_mtr_sram.cpp

test-mtr_sram:
	$(call vl_test,mtr_sram/1rw_d16w64,mtr_sram_1rw,DEPTH=16 WIDTH=64,$(MTR_SRAM_TB),31)
	$(call vl_test,mtr_sram/1rw_d256w24,mtr_sram_1rw,DEPTH=256 WIDTH=24,$(MTR_SRAM_TB),32)
	$(call vl_test,mtr_sram/1r1w_d16w64,mtr_sram_1r1w,DEPTH=16 WIDTH=64,$(MTR_SRAM_TB),33,-CFLAGS -DSRAM_1R1W)
	$(call vl_test,mtr_sram/1r1w_d256w24,mtr_sram_1r1w,DEPTH=256 WIDTH=24,$(MTR_SRAM_TB),34,-CFLAGS -DSRAM_1R1W)
