TOP_TESTS += test-range test-range-small
TEST_FOLDERS += $(ROOT)/build/range/large $(ROOT)/build/range/small

RANGE_TARGETS := test-range test-range-small

.PHONY: $(RANGE_TARGETS)

$(RANGE_TARGETS): export OPENBLAS_NUM_THREADS = 1
$(RANGE_TARGETS): export OMP_NUM_THREADS = 1

test-range:
	$(call sim_cocotb,$(ROOT)/build/range/large,ust_top,-F $(ROOT)/dv/sim_large.f,test_range,$(TOP_PYTHONPATH))

test-range-small:
	$(call sim_cocotb,$(ROOT)/build/range/small,ust_top,-F $(ROOT)/dv/sim_small.f,test_range,$(TOP_PYTHONPATH))
