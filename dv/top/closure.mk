TOP_TESTS += test-closure test-closure-small
TEST_FOLDERS += $(ROOT)/build/closure/large $(ROOT)/build/closure/small

CLOSURE_TARGETS := test-closure test-closure-small
CLOSURE_SMALL_TESTS := test_numeric_pivot test_start_v_by_guard test_search_fail test_later_search_fail \
  test_push_partial_strobes test_search_fail_after_pushed_search test_zero_channel_user test_switched_off_user \
  test_search_fail_job_in_scaled_range test_later_search_fail_job_in_scaled_range \
  test_pushed_search_job_in_scaled_range
closure_empty :=
closure_space := $(closure_empty) $(closure_empty)

.PHONY: $(CLOSURE_TARGETS)

$(CLOSURE_TARGETS): export OPENBLAS_NUM_THREADS = 1
$(CLOSURE_TARGETS): export OMP_NUM_THREADS = 1

test-closure:
	$(call sim_cocotb,$(ROOT)/build/closure/large,ust_top,-F $(ROOT)/dv/sim_large.f,test_closure,$(TOP_PYTHONPATH))

# the store and prefetch tests need the full-size H of the large build
test-closure-small: export COCOTB_TEST_FILTER = \.($(subst $(closure_space),|,$(CLOSURE_SMALL_TESTS)))$$
test-closure-small:
	$(call sim_cocotb,$(ROOT)/build/closure/small,ust_top,-F $(ROOT)/dv/sim_small.f,test_closure,$(TOP_PYTHONPATH))
