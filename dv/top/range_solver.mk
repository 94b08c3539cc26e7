TOP_TESTS += test-range-solver test-range-solver-small
TEST_FOLDERS += $(ROOT)/build/range_solver/large $(ROOT)/build/range_solver/small

RANGE_SOLVER_TARGETS := test-range-solver test-range-solver-small

.PHONY: $(RANGE_SOLVER_TARGETS)

$(RANGE_SOLVER_TARGETS): export OPENBLAS_NUM_THREADS = 1
$(RANGE_SOLVER_TARGETS): export OMP_NUM_THREADS = 1

test-range-solver:
	$(call sim_cocotb,$(ROOT)/build/range_solver/large,ust_top,-F $(ROOT)/dv/sim_large.f,test_range_solver,$(TOP_PYTHONPATH))

test-range-solver-small:
	$(call sim_cocotb,$(ROOT)/build/range_solver/small,ust_top,-F $(ROOT)/dv/sim_small.f,test_range_solver,$(TOP_PYTHONPATH))
