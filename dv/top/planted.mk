# stimulus for the planted checker faults, outside make test
.PHONY: test-planted-small checkers-planted

test-planted-small: export OPENBLAS_NUM_THREADS = 1
test-planted-small: export OMP_NUM_THREADS = 1

test-planted-small:
	$(call sim_cocotb,$(ROOT)/build/planted-small,ust_top,-F $(ROOT)/dv/sim_small.f,test_planted,$(TOP_PYTHONPATH))

# deliberate test bugs, each planted in a copy of the tree under build/planted
checkers-planted:
	$(PYTHON) dv/checkers/planted.py
