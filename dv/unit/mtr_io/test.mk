UNIT_TESTS += test-mtr_io

MTR_IO_TB := dv/unit/mtr_io/tb_mtr_io.cpp
MTR_IO_DL_TB := dv/unit/mtr_io/tb_mtr_io_dl.cpp

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_io-full test-mtr_io-small test-mtr_io-dl_full test-mtr_io-dl_small
test-mtr_io: test-mtr_io-full test-mtr_io-small test-mtr_io-dl_full test-mtr_io-dl_small

test-mtr_io-full:
	$(call vl_test,mtr_io/full,mtr_io,ANT=64 LAY=16 TEN=4,$(MTR_IO_TB),31)

test-mtr_io-small:
	$(call vl_test,mtr_io/small,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_TB),32)

test-mtr_io-dl_full:
	$(call vl_test,mtr_io/dl_full,mtr_io,ANT=64 LAY=16 TEN=4,$(MTR_IO_DL_TB),33)

test-mtr_io-dl_small:
	$(call vl_test,mtr_io/dl_small,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_DL_TB),34)
