UNIT_TESTS += test-mtr_sram

MTR_SRAM_TB := dv/unit/mtr_sram/tb_mtr_sram.cpp

# The macro builds define MTR_SRAM_MACROS as synthesis does and simulate the asap7 macro tiling
# with the project's macro models.
MTR_SRAM_MACRO_FLAGS := +define+MTR_SRAM_MACROS -f rtl/common/asap7/models.f

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_sram-1rw_d16w64 test-mtr_sram-1rw_d256w24 test-mtr_sram-1r1w_d16w64 test-mtr_sram-1r1w_d256w24 test-mtr_sram-1r1w_d256w200 test-mtr_sram-macro_1rw_d256w1024 test-mtr_sram-macro_1rw_d32w256 test-mtr_sram-macro_1rw_d512w100 test-mtr_sram-macro_1r1w_d256w200 test-mtr_sram-macro_1r1w_d320w70 test-mtr_sram-macro_1r1w_d48w100 test-mtr_sram-macro_1r1w_d16w300
test-mtr_sram: test-mtr_sram-1rw_d16w64 test-mtr_sram-1rw_d256w24 test-mtr_sram-1r1w_d16w64 test-mtr_sram-1r1w_d256w24 test-mtr_sram-1r1w_d256w200 test-mtr_sram-macro_1rw_d256w1024 test-mtr_sram-macro_1rw_d32w256 test-mtr_sram-macro_1rw_d512w100 test-mtr_sram-macro_1r1w_d256w200 test-mtr_sram-macro_1r1w_d320w70 test-mtr_sram-macro_1r1w_d48w100 test-mtr_sram-macro_1r1w_d16w300

test-mtr_sram-1rw_d16w64:
	$(call vl_test,mtr_sram/1rw_d16w64,mtr_sram_1rw,DEPTH=16 WIDTH=64,$(MTR_SRAM_TB),31)

test-mtr_sram-1rw_d256w24:
	$(call vl_test,mtr_sram/1rw_d256w24,mtr_sram_1rw,DEPTH=256 WIDTH=24,$(MTR_SRAM_TB),32)

test-mtr_sram-1r1w_d16w64:
	$(call vl_test,mtr_sram/1r1w_d16w64,mtr_sram_1r1w,DEPTH=16 WIDTH=64,$(MTR_SRAM_TB),33,-CFLAGS -DSRAM_1R1W)

test-mtr_sram-1r1w_d256w24:
	$(call vl_test,mtr_sram/1r1w_d256w24,mtr_sram_1r1w,DEPTH=256 WIDTH=24,$(MTR_SRAM_TB),34,-CFLAGS -DSRAM_1R1W)

test-mtr_sram-1r1w_d256w200:
	$(call vl_test,mtr_sram/1r1w_d256w200,mtr_sram_1r1w,DEPTH=256 WIDTH=200,$(MTR_SRAM_TB),35,-CFLAGS -DSRAM_1R1W)

test-mtr_sram-macro_1rw_d256w1024:
	$(call vl_test,mtr_sram/macro_1rw_d256w1024,mtr_sram_1rw,DEPTH=256 WIDTH=1024,$(MTR_SRAM_TB),41,$(MTR_SRAM_MACRO_FLAGS))

test-mtr_sram-macro_1rw_d32w256:
	$(call vl_test,mtr_sram/macro_1rw_d32w256,mtr_sram_1rw,DEPTH=32 WIDTH=256,$(MTR_SRAM_TB),42,$(MTR_SRAM_MACRO_FLAGS))

test-mtr_sram-macro_1rw_d512w100:
	$(call vl_test,mtr_sram/macro_1rw_d512w100,mtr_sram_1rw,DEPTH=512 WIDTH=100,$(MTR_SRAM_TB),43,$(MTR_SRAM_MACRO_FLAGS))

test-mtr_sram-macro_1r1w_d256w200:
	$(call vl_test,mtr_sram/macro_1r1w_d256w200,mtr_sram_1r1w,DEPTH=256 WIDTH=200,$(MTR_SRAM_TB),44,-CFLAGS -DSRAM_1R1W $(MTR_SRAM_MACRO_FLAGS))

test-mtr_sram-macro_1r1w_d320w70:
	$(call vl_test,mtr_sram/macro_1r1w_d320w70,mtr_sram_1r1w,DEPTH=320 WIDTH=70,$(MTR_SRAM_TB),45,-CFLAGS -DSRAM_1R1W $(MTR_SRAM_MACRO_FLAGS))

test-mtr_sram-macro_1r1w_d48w100:
	$(call vl_test,mtr_sram/macro_1r1w_d48w100,mtr_sram_1r1w,DEPTH=48 WIDTH=100,$(MTR_SRAM_TB),46,-CFLAGS -DSRAM_1R1W $(MTR_SRAM_MACRO_FLAGS))

test-mtr_sram-macro_1r1w_d16w300:
	$(call vl_test,mtr_sram/macro_1r1w_d16w300,mtr_sram_1r1w,DEPTH=16 WIDTH=300,$(MTR_SRAM_TB),47,-CFLAGS -DSRAM_1R1W $(MTR_SRAM_MACRO_FLAGS))
