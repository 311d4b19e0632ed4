UNIT_TESTS += test-mtr_rst_sync

test-mtr_rst_sync:
	$(call vl_test,mtr_rst_sync/base,mtr_rst_sync,,dv/unit/mtr_rst_sync/tb_mtr_rst_sync.cpp,41)
