REVIEW_TARGETS := test-review test-review-case1 test-review-case2 test-review-case3 test-review-latency \
  test-review-util test-review-util-small

TOP_TESTS += $(REVIEW_TARGETS)
TEST_FOLDERS += $(patsubst test-%,$(ROOT)/build/%,$(REVIEW_TARGETS))

.PHONY: $(REVIEW_TARGETS)

$(REVIEW_TARGETS): export OPENBLAS_NUM_THREADS = 1
$(REVIEW_TARGETS): export OMP_NUM_THREADS = 1

# The full-size jobs run as targets of their own, so that they can run beside the rest, and
# test-review runs every test that they do not name.
REVIEW_OWN_TESTS := test_case1_unit_budget|test_case2_large_budget|test_case3_mixed
REVIEW_OWN_TESTS := $(REVIEW_OWN_TESTS)|test_latency_full_size|test_hv_utilization

test-review: export COCOTB_TEST_FILTER = \.(?!($(REVIEW_OWN_TESTS))$$)
test-review-case1: export COCOTB_TEST_FILTER = \.test_case1_unit_budget$$
test-review-case2: export COCOTB_TEST_FILTER = \.test_case2_large_budget$$
test-review-case3: export COCOTB_TEST_FILTER = \.test_case3_mixed$$
test-review-latency: export COCOTB_TEST_FILTER = \.test_latency_full_size$$
test-review-util test-review-util-small: export COCOTB_TEST_FILTER = \.test_hv_utilization$$

test-review test-review-case1 test-review-case2 test-review-case3 test-review-latency test-review-util: test-%:
	$(call sim_cocotb,$(ROOT)/build/$*,ust_top,-F $(ROOT)/dv/sim_large.f,test_review,$(TOP_PYTHONPATH))

test-review-util-small:
	$(call sim_cocotb,$(ROOT)/build/review-util-small,ust_top,-F $(ROOT)/dv/sim_small.f,test_review,$(TOP_PYTHONPATH))
