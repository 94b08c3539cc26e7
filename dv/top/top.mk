TOP_TESTS += model-test test-top test-top-small test-top-verilator
TEST_FOLDERS += $(ROOT)/build/top-uniform $(ROOT)/build/top-corner $(ROOT)/build/top-rest \
  $(ROOT)/build/top-small $(ROOT)/build/top-verilator

TOP_PYTHONPATH := $(ROOT)/dv/top:$(ROOT)/dv/model
TOP_VERILATOR_TEST ?= test_smoke_job
TOP_VERILATOR_FILES ?= $(ROOT)/dv/sim_large.f
TOP_VERILATOR_JOBS ?= $(shell nproc)
TOP_PARTS := test-top-uniform test-top-corner test-top-rest

.PHONY: model-test test-top test-top-small test-top-verilator $(TOP_PARTS)

# the model's matrices are small, and a threaded BLAS only adds contention
model-test $(TOP_PARTS) test-top-small test-top-verilator: export OPENBLAS_NUM_THREADS = 1
model-test $(TOP_PARTS) test-top-small test-top-verilator: export OMP_NUM_THREADS = 1

# pytest exits 5 when it collects nothing, which fails the recipe as any other non-zero code
model-test:
	cd $(ROOT)/dv/model && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(TOP_PYTHONPATH) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider test_model.py test_float_run.py $(ROOT)/dv/top/test_check.py

# The large build runs test_top in three simulations side by side, each with a part of its tests.
# The last part takes every test that the others do not name, so a new test cannot be missed.
TOP_CORNER_TESTS := test_corner_jobs|test_bus_errors|test_mixed_jobs|test_smoke_job|test_registers

test-top: $(TOP_PARTS)

test-top-uniform: export COCOTB_TEST_FILTER = \.test_uniform_jobs$$
test-top-corner: export COCOTB_TEST_FILTER = \.($(TOP_CORNER_TESTS))$$
test-top-rest: export COCOTB_TEST_FILTER = \.(?!(test_uniform_jobs|$(TOP_CORNER_TESTS))$$)

$(TOP_PARTS): test-%:
	$(call sim_cocotb,$(ROOT)/build/$*,ust_top,-F $(ROOT)/dv/sim_large.f,test_top,$(TOP_PYTHONPATH))

test-top-small:
	$(call sim_cocotb,$(ROOT)/build/top-small,ust_top,-F $(ROOT)/dv/sim_small.f,test_top,$(TOP_PYTHONPATH))

# One test of the same testbench under Verilator, which also counts line coverage. The model is
# compiled unoptimized because the C++ build, not the short run, takes the time. It compiles with
# jobs of its own, as the coverage models do, because under make ci the shared pool is full and
# this build is on the longest path.
test-top-verilator:
	rm -rf $(ROOT)/build/top-verilator && mkdir -p $(ROOT)/build/top-verilator
	cd $(ROOT)/build/top-verilator && PYTHONPATH=$(TOP_PYTHONPATH) COCOTB_RANDOM_SEED=1 \
	  COMPILE_ARGS="-F $(TOP_VERILATOR_FILES) --assert --timing --coverage-line -Wno-fatal" \
	  $(MAKE) -f $$(cocotb-config --makefiles)/Makefile.sim SIM=verilator TOPLEVEL_LANG=verilog \
	  COCOTB_TOPLEVEL=ust_top COCOTB_TEST_MODULES=test_top COCOTB_TEST_FILTER=$(TOP_VERILATOR_TEST) \
	  COCOTB_RESULTS_FILE=results.xml SIM_BUILD=sim_build VERILOG_SOURCES= \
	  BUILD_ARGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(VERILATOR_CXX_ARGS) -j$(TOP_VERILATOR_JOBS)" \
	  > sim.log 2>&1; rc=$$?; tail -n 4 sim.log; \
	  if [ $$rc -ne 0 ]; then echo "verilator run exited $$rc, see build/top-verilator/sim.log"; exit 1; fi
	$(PYTHON) dv/check_results.py $(ROOT)/build/top-verilator/results.xml
