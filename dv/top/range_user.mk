TOP_TESTS += test-range-user test-range-user-small
TEST_FOLDERS += $(ROOT)/build/range_user/large $(ROOT)/build/range_user/small

RANGE_USER_TARGETS := test-range-user test-range-user-small

.PHONY: $(RANGE_USER_TARGETS)

$(RANGE_USER_TARGETS): export OPENBLAS_NUM_THREADS = 1
$(RANGE_USER_TARGETS): export OMP_NUM_THREADS = 1

test-range-user:
	$(call sim_cocotb,$(ROOT)/build/range_user/large,ust_top,-F $(ROOT)/dv/sim_large.f,test_range_user,$(TOP_PYTHONPATH))

test-range-user-small:
	$(call sim_cocotb,$(ROOT)/build/range_user/small,ust_top,-F $(ROOT)/dv/sim_small.f,test_range_user,$(TOP_PYTHONPATH))
