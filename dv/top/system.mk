TOP_TESTS += test-system test-system-small test-system-random
TEST_FOLDERS += $(addprefix $(ROOT)/build/system/,large-traffic large-rest small random-traffic random-rest)

SYSTEM_TWO_STATE_SEED ?= 5
SYSTEM_PYTHONPATH := $(ROOT)/dv/top:$(ROOT)/dv/model
SYSTEM_PARTS := test-system-traffic test-system-rest test-system-random-traffic test-system-random-rest

.PHONY: test-system test-system-small test-system-random $(SYSTEM_PARTS)

$(SYSTEM_PARTS) test-system-small: export OPENBLAS_NUM_THREADS = 1
$(SYSTEM_PARTS) test-system-small: export OMP_NUM_THREADS = 1

# the large build and the random start run test_system in two simulations each, the second with
# every test that the first does not name
SYSTEM_TRAFFIC_TESTS := test_random_handshakes|test_back_to_back_mixed|test_bad_behind_prefetch

test-system: test-system-traffic test-system-rest
test-system-random: test-system-random-traffic test-system-random-rest

test-system-traffic test-system-random-traffic: export COCOTB_TEST_FILTER = \.($(SYSTEM_TRAFFIC_TESTS))$$
test-system-rest test-system-random-rest: export COCOTB_TEST_FILTER = \.(?!($(SYSTEM_TRAFFIC_TESTS))$$)

test-system-traffic test-system-rest: test-system-%:
	$(call sim_cocotb,$(ROOT)/build/system/large-$*,ust_top,-F $(ROOT)/dv/sim_large.f,test_system,$(SYSTEM_PYTHONPATH))

test-system-small:
	$(call sim_cocotb,$(ROOT)/build/system/small,ust_top,-F $(ROOT)/dv/sim_small.f,test_system,$(SYSTEM_PYTHONPATH))

# Every flop of the block starts from a random value until the first reset, so the first test of
# each part starts from it.
test-system-random-traffic test-system-random-rest: test-system-random-%:
	$(call sim_cocotb,$(ROOT)/build/system/random-$*,ust_top,-F $(ROOT)/dv/sim_small.f,test_system,$(SYSTEM_PYTHONPATH),--two-state=random:$(SYSTEM_TWO_STATE_SEED) --two-state-module ust_top)
