UNIT_TESTS += test-mtr_io

MTR_IO_TB := dv/unit/mtr_io/tb_mtr_io.cpp
MTR_IO_DL_TB := dv/unit/mtr_io/tb_mtr_io_dl.cpp

test-mtr_io:
	$(call vl_test,mtr_io/full,mtr_io,ANT=64 LAY=16 TEN=4,$(MTR_IO_TB),31)
	$(call vl_test,mtr_io/small,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_TB),32)
	$(call vl_test,mtr_io/dl_full,mtr_io,ANT=64 LAY=16 TEN=4,$(MTR_IO_DL_TB),33)
	$(call vl_test,mtr_io/dl_small,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_DL_TB),34)
