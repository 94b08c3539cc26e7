TOP_TESTS += test-system test-system-small test-system-random
TEST_FOLDERS += $(addprefix $(ROOT)/build/system/,large small random)

SYSTEM_TWO_STATE_SEED ?= 5
SYSTEM_PYTHONPATH := $(ROOT)/dv/top:$(ROOT)/dv/model

.PHONY: test-system test-system-small test-system-random

test-system test-system-small test-system-random: export OPENBLAS_NUM_THREADS = 1
test-system test-system-small test-system-random: export OMP_NUM_THREADS = 1

test-system:
	$(call sim_cocotb,$(ROOT)/build/system/large,ust_top,-F $(ROOT)/dv/sim_large.f,test_system,$(SYSTEM_PYTHONPATH))

test-system-small:
	$(call sim_cocotb,$(ROOT)/build/system/small,ust_top,-F $(ROOT)/dv/sim_small.f,test_system,$(SYSTEM_PYTHONPATH))

# every flop of the block starts from a random value until the first reset
test-system-random:
	$(call sim_cocotb,$(ROOT)/build/system/random,ust_top,-F $(ROOT)/dv/sim_small.f,test_system,$(SYSTEM_PYTHONPATH),--two-state=random:$(SYSTEM_TWO_STATE_SEED) --two-state-module ust_top)
