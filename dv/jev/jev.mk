TOP_TESTS += model-test-jev test-jev perf-jev-32
TEST_FOLDERS += $(ROOT)/build/jev-sizes $(ROOT)/build/jev-corner $(ROOT)/build/jev-rest $(ROOT)/build/perf-jev-32

JEV_PYTHONPATH := $(ROOT)/dv/jev:$(ROOT)/dv/model
JEV_SOURCES := -F $(ROOT)/dv/sim_jev.f
JEV_SEEDS ?= 0-199
JEV_PARTS := test-jev-sizes test-jev-corner test-jev-rest

.PHONY: model-test-jev test-jev $(JEV_PARTS) test-jev-long perf-jev perf-jev-32 accuracy-jev accuracy-jev-model

model-test-jev $(JEV_PARTS) test-jev-long perf-jev perf-jev-32 accuracy-jev accuracy-jev-model: export OPENBLAS_NUM_THREADS = 1
model-test-jev $(JEV_PARTS) test-jev-long perf-jev perf-jev-32 accuracy-jev accuracy-jev-model: export OMP_NUM_THREADS = 1
perf-jev accuracy-jev accuracy-jev-model: export JEV_SEEDS := $(JEV_SEEDS)
accuracy-jev-model: export JEV_SWEEPS := $(JEV_SWEEPS)

# pytest exits 5 when it collects nothing, which fails the recipe as any other non-zero code
model-test-jev:
	cd $(ROOT)/dv/jev && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(JEV_PYTHONPATH) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider test_jev_model.py test_jev_check.py

# test_jev_top runs in three simulations side by side, the last with every test not named before
JEV_CORNER_TESTS := test_numeric_corners|test_random_jobs|test_backpressure

test-jev: $(JEV_PARTS)

test-jev-sizes: export COCOTB_TEST_FILTER = \.test_size_sequence$$
test-jev-corner: export COCOTB_TEST_FILTER = \.($(JEV_CORNER_TESTS))$$
test-jev-rest: export COCOTB_TEST_FILTER = \.(?!(test_size_sequence|$(JEV_CORNER_TESTS))$$)

$(JEV_PARTS): test-%:
	$(call sim_cocotb,$(ROOT)/build/$*,ust_jev,$(JEV_SOURCES),test_jev_top,$(JEV_PYTHONPATH))

# full-size jobs of several sweeps, outside CI for their run time
test-jev-long:
	$(call sim_cocotb,$(ROOT)/build/jev-long,ust_jev,$(JEV_SOURCES),test_jev_long,$(JEV_PYTHONPATH))

# the latency targets, printed with their phases; CI measures the M = 32 job, whose run is short
perf-jev: export JEV_PERF_SIZES = 32 64
perf-jev-32: export JEV_PERF_SIZES = 32

perf-jev perf-jev-32:
	$(call sim_cocotb,$(ROOT)/build/$@,ust_jev,$(JEV_SOURCES),test_jev_perf,$(JEV_PYTHONPATH))
	@grep -h -e "cycles from the descriptor AR" -e "float64 run" $(ROOT)/build/$@/sim.log | sed 's/.*cocotb.ust_jev *//'

# the accuracy campaign; JEV_SEEDS=0-4 runs a few seeds, and JEV_SHARD names the build folder of
# one of several runs side by side
accuracy-jev:
	$(call sim_cocotb,$(ROOT)/build/jev-accuracy$(JEV_SHARD),ust_jev,$(JEV_SOURCES),test_jev_accuracy,$(JEV_PYTHONPATH))

accuracy-jev-model:
	cd $(ROOT)/dv/jev && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(JEV_PYTHONPATH) $(PYTHON) accuracy_model.py
