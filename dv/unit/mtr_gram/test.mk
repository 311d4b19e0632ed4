UNIT_TESTS += test-mtr_gram

MTR_GRAM_TB = dv/unit/mtr_gram/tb_mtr_gram.cpp $(MODEL_LIB)

# Each build is its own target, so that make -j builds them side by side.
.PHONY: test-mtr_gram-full test-mtr_gram-small
test-mtr_gram: test-mtr_gram-full test-mtr_gram-small

test-mtr_gram-full:
	$(call vl_test,mtr_gram/full,mtr_gram,ANT=64 LAY=16 TEN=4,$(MTR_GRAM_TB),41)

test-mtr_gram-small:
	$(call vl_test,mtr_gram/small,mtr_gram,ANT=8 LAY=4 TEN=4,$(MTR_GRAM_TB),42)
