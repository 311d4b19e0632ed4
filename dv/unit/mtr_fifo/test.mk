UNIT_TESTS += test-mtr_fifo

MTR_FIFO_TB := dv/unit/mtr_fifo/tb_mtr_fifo.cpp

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_fifo-d4w8 test-mtr_fifo-d16w40 test-mtr_fifo-d2w64
test-mtr_fifo: test-mtr_fifo-d4w8 test-mtr_fifo-d16w40 test-mtr_fifo-d2w64

test-mtr_fifo-d4w8:
	$(call vl_test,mtr_fifo/d4w8,mtr_fifo,DEPTH=4 WIDTH=8,$(MTR_FIFO_TB),11)

test-mtr_fifo-d16w40:
	$(call vl_test,mtr_fifo/d16w40,mtr_fifo,DEPTH=16 WIDTH=40,$(MTR_FIFO_TB),12)

test-mtr_fifo-d2w64:
	$(call vl_test,mtr_fifo/d2w64,mtr_fifo,DEPTH=2 WIDTH=64,$(MTR_FIFO_TB),13)
