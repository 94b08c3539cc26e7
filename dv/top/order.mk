TOP_TESTS += test-order
TEST_FOLDERS += $(ROOT)/build/order

.PHONY: test-order

test-order: export OPENBLAS_NUM_THREADS = 1
test-order: export OMP_NUM_THREADS = 1

# the order tests need the full-size H of the large build
test-order:
	$(call sim_cocotb,$(ROOT)/build/order,ust_top,-F $(ROOT)/dv/sim_large.f,test_order,$(TOP_PYTHONPATH))
