UNIT_TESTS += test-mtr_io

MTR_IO_TB := dv/unit/mtr_io/tb_mtr_io.cpp
MTR_IO_RTL := rtl/io/mtr_io_ingress.v rtl/io/mtr_io_pack.v rtl/io/mtr_io_egress.v rtl/io/mtr_io_dlq.v \
	rtl/io/mtr_io.v
MTR_IO_CHK := rtl/checkers/mtr_io_chk.sv
# Until the unit is in the shared file lists it is added here.
MTR_IO_EXTRA := $(if $(shell grep -s mtr_io.v $(RTL_F)),,$(MTR_IO_RTL)) \
	$(if $(shell grep -s mtr_io_chk $(RTL_F) $(CHK_F)),,$(MTR_IO_CHK))

test-mtr_io:
	$(call vl_test,mtr_io/full,mtr_io,ANT=64 LAY=16 TEN=4,$(MTR_IO_TB),31,$(MTR_IO_EXTRA))
	$(call vl_test,mtr_io/small,mtr_io,ANT=8 LAY=4 TEN=4,$(MTR_IO_TB),32,$(MTR_IO_EXTRA))
