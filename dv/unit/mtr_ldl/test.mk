UNIT_TESTS += test-mtr_ldl

MTR_LDL_TB = dv/unit/mtr_ldl/tb_mtr_ldl.cpp $(MODEL_LIB)
MTR_RECIP_TB = dv/unit/mtr_ldl/tb_mtr_recip.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_ldl-full test-mtr_ldl-small test-mtr_ldl-recip24 test-mtr_ldl-recip32 test-mtr_ldl-rsqrt24 test-mtr_ldl-rsqrt32 test-mtr_ldl-rsqrt54
test-mtr_ldl: test-mtr_ldl-full test-mtr_ldl-small test-mtr_ldl-recip24 test-mtr_ldl-recip32 test-mtr_ldl-rsqrt24 test-mtr_ldl-rsqrt32 test-mtr_ldl-rsqrt54

test-mtr_ldl-full:
	$(call vl_test,mtr_ldl/full,mtr_ldl,ANT=64 LAY=16 TEN=4,$(MTR_LDL_TB),31)

test-mtr_ldl-small:
	$(call vl_test,mtr_ldl/small,mtr_ldl,ANT=8 LAY=4 TEN=4,$(MTR_LDL_TB),32)

test-mtr_ldl-recip24:
	$(call vl_test,mtr_ldl/recip24,mtr_recip,IN_W=24,$(MTR_RECIP_TB),33)

test-mtr_ldl-recip32:
	$(call vl_test,mtr_ldl/recip32,mtr_recip,IN_W=32,$(MTR_RECIP_TB),34)

test-mtr_ldl-rsqrt24:
	$(call vl_test,mtr_ldl/rsqrt24,mtr_rsqrt,IN_W=24,$(MTR_RECIP_TB),35,-CFLAGS -DTB_RSQRT)

test-mtr_ldl-rsqrt32:
	$(call vl_test,mtr_ldl/rsqrt32,mtr_rsqrt,IN_W=32,$(MTR_RECIP_TB),36,-CFLAGS -DTB_RSQRT)

test-mtr_ldl-rsqrt54:
	$(call vl_test,mtr_ldl/rsqrt54,mtr_rsqrt,IN_W=54,$(MTR_RECIP_TB),37,-CFLAGS -DTB_RSQRT)
