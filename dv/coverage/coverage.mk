COV_DIR ?= $(ROOT)/build/coverage
COV_JOBS ?= $(shell nproc)
COV_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_VERILATOR_ARGS := --assert --timing --coverage-line -Wno-fatal

# run sources
COV_INC_LARGE := +incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large
COV_INC_SMALL := +incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small
COV_LIB := -F $(ROOT)/rtl/lib/lib.f
COV_RAM := -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f
COV_UNIT := $(ROOT)/dv/unit

# the top-level tests run one to a process on a shared model, so the longest test sets the time
COV_TOP_TESTS := $(shell sed -n '/^@cocotb.test/{n;s/^async def \([a-z0-9_]*\).*/\1/p}' $(ROOT)/dv/top/test_top.py)
COV_SYSTEM_TESTS := $(shell sed -n '/^@cocotb.test/{n;s/^async def \([a-z0-9_]*\).*/\1/p}' $(ROOT)/dv/top/test_system.py)
COV_TOP_RUNS := $(addprefix top-small-,$(COV_TOP_TESTS)) $(addprefix top-small-system-,$(COV_SYSTEM_TESTS))
COV_UNIT_RUNS := lib mac-small mac-large chol-small chol-large ctl-small ctl-large dma-small dma-large \
  mem-ram mem-small mem-large pwr-small pwr-large user-small user-large
COV_CLOSURE_RUNS := $(addprefix top-small-closure-,$(CLOSURE_SMALL_TESTS))
COV_RUNS := $(COV_TOP_RUNS) top-small-cover $(COV_CLOSURE_RUNS) $(COV_UNIT_RUNS)
COV_TOP_BUILD := $(COV_DIR)/top-small-build/sim_build

.PHONY: coverage ci-coverage coverage-runs coverage-build-top-small $(addprefix coverage-run-,$(COV_RUNS))

# $(call cov_make,folder,toplevel,sources,test module,python path,plusargs,model folder,make goal,
#   make words,model build words)
cov_make = cd $(1) && PYTHONPATH=$(5) COCOTB_RANDOM_SEED=$(SIM_SEED) \
	  OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 \
	  COMPILE_ARGS="$(3) $(COV_VERILATOR_ARGS)" COCOTB_PLUSARGS="$(6)" \
	  $(MAKE) --no-print-directory -f $$(cocotb-config --makefiles)/Makefile.sim SIM=verilator \
	  TOPLEVEL_LANG=verilog COCOTB_TOPLEVEL=$(2) COCOTB_TEST_MODULES=$(4) $(9) \
	  COCOTB_RESULTS_FILE=results.xml SIM_BUILD=$(7) VERILOG_SOURCES= BUILD_ARGS="$(COV_OPT) $(VERILATOR_CXX_ARGS) $(10)" $(8) \
	  > sim.log 2>&1

# $(call cov_cocotb,run,toplevel,sources,test module,python path,plusargs)
define cov_cocotb
	@rm -rf $(COV_DIR)/$(1) && mkdir -p $(COV_DIR)/$(1)
	@$(call cov_make,$(COV_DIR)/$(1),$(2),$(3),$(4),$(5),$(6),sim_build); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage run $(1) exited $$rc, see $(COV_DIR)/$(1)/sim.log"; exit 1; fi
	@echo "coverage run $(1) done"
endef

COV_TOP_PATH = $(ROOT)/dv/top:$(ROOT)/dv/model

# The model of every top-level run compiles with jobs of its own rather than from the shared pool,
# because it is on the longest path and the unit runs would otherwise take most of the slots.
coverage-build-top-small:
	@rm -rf $(COV_DIR)/top-small-build && mkdir -p $(COV_DIR)/top-small-build
	@$(call cov_make,$(COV_DIR)/top-small-build,ust_top,-F $(ROOT)/dv/sim_small.f,test_top,$(COV_TOP_PATH),,$(COV_TOP_BUILD),$(COV_TOP_BUILD)/Vtop,,-j$(COV_JOBS)); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage build of ust_top exited $$rc, see $(COV_DIR)/top-small-build/sim.log"; exit 1; fi
	@echo "coverage build top-small done"

$(addprefix coverage-run-top-small-,$(COV_TOP_TESTS)): coverage-run-top-small-%: coverage-build-top-small
	@rm -rf $(COV_DIR)/top-small-$* && mkdir -p $(COV_DIR)/top-small-$*
	@$(call cov_make,$(COV_DIR)/top-small-$*,ust_top,-F $(ROOT)/dv/sim_small.f,test_top,$(COV_TOP_PATH),,$(COV_TOP_BUILD),,COCOTB_TEST_FILTER=$*); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage run top-small-$* exited $$rc, see $(COV_DIR)/top-small-$*/sim.log"; exit 1; fi
	@echo "coverage run top-small-$* done"

$(addprefix coverage-run-top-small-system-,$(COV_SYSTEM_TESTS)): coverage-run-top-small-system-%: coverage-build-top-small
	@rm -rf $(COV_DIR)/top-small-system-$* && mkdir -p $(COV_DIR)/top-small-system-$*
	@$(call cov_make,$(COV_DIR)/top-small-system-$*,ust_top,-F $(ROOT)/dv/sim_small.f,test_system,$(COV_TOP_PATH),,$(COV_TOP_BUILD),,COCOTB_TEST_FILTER=$*); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage run top-small-system-$* exited $$rc, see $(COV_DIR)/top-small-system-$*/sim.log"; exit 1; fi
	@echo "coverage run top-small-system-$* done"

# top-level cases of the test plan that test_top does not reach
coverage-run-top-small-cover: coverage-build-top-small
	@rm -rf $(COV_DIR)/top-small-cover && mkdir -p $(COV_DIR)/top-small-cover
	@$(call cov_make,$(COV_DIR)/top-small-cover,ust_top,-F $(ROOT)/dv/sim_small.f,test_cover_top,$(ROOT)/dv/coverage:$(COV_TOP_PATH),,$(COV_TOP_BUILD)); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage run top-small-cover exited $$rc, see $(COV_DIR)/top-small-cover/sim.log"; exit 1; fi
	@echo "coverage run top-small-cover done"

$(addprefix coverage-run-top-small-closure-,$(CLOSURE_SMALL_TESTS)): coverage-run-top-small-closure-%: coverage-build-top-small
	@rm -rf $(COV_DIR)/top-small-closure-$* && mkdir -p $(COV_DIR)/top-small-closure-$*
	@$(call cov_make,$(COV_DIR)/top-small-closure-$*,ust_top,-F $(ROOT)/dv/sim_small.f,test_closure,$(COV_TOP_PATH),,$(COV_TOP_BUILD),,COCOTB_TEST_FILTER=$*); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage run top-small-closure-$* exited $$rc, see $(COV_DIR)/top-small-closure-$*/sim.log"; exit 1; fi
	@echo "coverage run top-small-closure-$* done"

coverage-run-lib:
	$(call cov_cocotb,lib,tb_lib,$(COV_INC_LARGE) $(COV_LIB) $(COV_UNIT)/lib/tb_lib.v,test_lib,$(COV_UNIT)/lib:$(ROOT)/dv/model)

COV_MAC = $(COV_LIB) -F $(ROOT)/rtl/mac/mac.f -F $(ROOT)/dv/checkers/mac/mac.f
coverage-run-mac-small coverage-run-mac-large: coverage-run-mac-%:
	$(call cov_cocotb,mac-$*,ust_mac,$(COV_INC_$(call cov_upper,$*)) $(COV_MAC),test_mac,$(COV_UNIT)/mac:$(ROOT)/dv/model)

COV_CHOL = $(COV_LIB) $(COV_RAM) -F $(ROOT)/rtl/chol/chol.f -F $(ROOT)/dv/checkers/chol/chol.f $(COV_UNIT)/chol/tb_chol.v
coverage-run-chol-small coverage-run-chol-large: coverage-run-chol-%:
	$(call cov_cocotb,chol-$*,tb_chol,$(COV_INC_$(call cov_upper,$*)) $(COV_CHOL),test_chol,$(COV_UNIT)/chol:$(ROOT)/dv/model)

COV_CTL = -F $(ROOT)/rtl/ctl/ctl.f -F $(ROOT)/dv/checkers/ctl/ctl.f
coverage-run-ctl-small coverage-run-ctl-large: coverage-run-ctl-%:
	$(call cov_cocotb,ctl-$*,ust_ctl,$(COV_INC_$(call cov_upper,$*)) $(COV_CTL),test_ctl,$(COV_UNIT)/ctl,+ust_build=$*)

COV_DMA = $(COV_LIB) -F $(ROOT)/rtl/dma/dma.f -F $(ROOT)/dv/checkers/dma/dma.f
coverage-run-dma-small coverage-run-dma-large: coverage-run-dma-%:
	$(call cov_cocotb,dma-$*,ust_dma,$(COV_INC_$(call cov_upper,$*)) $(COV_DMA),test_dma,$(COV_UNIT)/dma:$(ROOT)/dv/model)

coverage-run-mem-ram:
	$(call cov_cocotb,mem-ram,tb_ram,$(COV_RAM) $(COV_UNIT)/mem/tb_ram.v,test_ram,$(COV_UNIT)/mem)

COV_MEM = $(COV_LIB) $(COV_RAM) -F $(ROOT)/rtl/mem/mem.f -F $(ROOT)/dv/checkers/mem/mem.f
coverage-run-mem-large coverage-run-mem-small: coverage-run-mem-%:
	$(call cov_cocotb,mem-$*,ust_mem,$(COV_INC_$(call cov_upper,$*)) $(COV_MEM),test_mem,$(COV_UNIT)/mem:$(ROOT)/dv/model)

COV_PWR = $(COV_LIB) -F $(ROOT)/rtl/pwr/pwr.f -F $(ROOT)/dv/checkers/pwr/pwr.f
coverage-run-pwr-small coverage-run-pwr-large: coverage-run-pwr-%:
	$(call cov_cocotb,pwr-$*,ust_pwr,$(COV_INC_$(call cov_upper,$*)) $(COV_PWR),test_pwr,$(COV_UNIT)/pwr:$(ROOT)/dv/model)

COV_USER = $(COV_LIB) $(COV_RAM) -F $(ROOT)/rtl/user/user.f -F $(ROOT)/dv/checkers/user/user.f
coverage-run-user-small coverage-run-user-large: coverage-run-user-%:
	$(call cov_cocotb,user-$*,ust_user,$(COV_INC_$(call cov_upper,$*)) $(COV_USER),test_user,$(COV_UNIT)/user:$(ROOT)/dv/model)

cov_upper = $(if $(filter large,$(1)),LARGE,SMALL)

# The Jacobi engine's runs: every test of test_jev_top, one to a process on one shared model, and
# the testbenches of ust_jang, of the sweep core and of ust_jdma with ust_jctl
COV_JEV_TESTS := $(shell sed -n '/^@cocotb.test/{n;s/^async def \([a-z0-9_]*\).*/\1/p}' $(ROOT)/dv/jev/test_jev_top.py)
COV_JEV_TOP_RUNS := $(addprefix jev-,$(COV_JEV_TESTS))
COV_JEV_UNIT_RUNS := jang jrot jdma
COV_JEV_RUNS := $(COV_JEV_TOP_RUNS) $(COV_JEV_UNIT_RUNS)
COV_JEV_BUILD := $(COV_DIR)/jev-build/sim_build
COV_JEV_PATH = $(ROOT)/dv/jev:$(ROOT)/dv/model

# the results file of every run of both blocks, for the closing count of CI
COV_RESULTS = $(foreach run,$(COV_RUNS) $(COV_JEV_RUNS),$(COV_DIR)/$(run)/results.xml)

.PHONY: coverage-jev coverage-runs-jev coverage-build-jev $(addprefix coverage-run-,$(COV_JEV_RUNS))

coverage-build-jev:
	@rm -rf $(COV_DIR)/jev-build && mkdir -p $(COV_DIR)/jev-build
	@$(call cov_make,$(COV_DIR)/jev-build,ust_jev,-F $(ROOT)/dv/sim_jev.f,test_jev_top,$(COV_JEV_PATH),,$(COV_JEV_BUILD),$(COV_JEV_BUILD)/Vtop,,-j$(COV_JOBS)); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage build of ust_jev exited $$rc, see $(COV_DIR)/jev-build/sim.log"; exit 1; fi
	@echo "coverage build jev done"

$(addprefix coverage-run-jev-,$(COV_JEV_TESTS)): coverage-run-jev-%: coverage-build-jev
	@rm -rf $(COV_DIR)/jev-$* && mkdir -p $(COV_DIR)/jev-$*
	@$(call cov_make,$(COV_DIR)/jev-$*,ust_jev,-F $(ROOT)/dv/sim_jev.f,test_jev_top,$(COV_JEV_PATH),,$(COV_JEV_BUILD),,COCOTB_TEST_FILTER=$*); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "coverage run jev-$* exited $$rc, see $(COV_DIR)/jev-$*/sim.log"; exit 1; fi
	@echo "coverage run jev-$* done"

coverage-run-jang:
	$(call cov_cocotb,jang,ust_jang,+incdir+$(ROOT)/rtl/include $(JANG_SOURCES),test_jang,$(COV_UNIT)/jang)

# The sweep at every size is left out for its run time. The quotes are kept in the value because
# cocotb's makefile passes it on through a shell command line.
coverage-run-jrot: export COCOTB_TEST_FILTER = '^(?!.*test_order_every_size)'
coverage-run-jrot:
	$(call cov_cocotb,jrot,tb_jcore,+incdir+$(ROOT)/rtl/include $(JROT_SOURCES),test_jrot,$(COV_UNIT)/jrot)

coverage-run-jdma:
	$(call cov_cocotb,jdma,tb_jdma,$(JDMA_SOURCES),test_jdma,$(COV_UNIT)/jdma)

coverage-runs-jev: $(addprefix coverage-run-,$(COV_JEV_RUNS))

# the top-level runs come first, so they start as soon as their model is built
coverage-runs: $(addprefix coverage-run-,$(COV_RUNS)) coverage-runs-jev

cov_report = $(PYTHON) dv/coverage/cov_report.py --root $(ROOT) --out $(COV_DIR) --runs "$(COV_RUNS)" \
	  --top-runs "$(COV_TOP_RUNS) top-small-cover $(COV_CLOSURE_RUNS)" --exclusions dv/coverage/exclusions.txt \
	  --cover-points dv/coverage/cover_points.txt > $(COV_DIR)/report.txt; report=$$?; \
	cat $(COV_DIR)/report.txt

# the engine's figures cover its own sources under rtl/jev; the shared library, RAM wrappers,
# FIFO, register block and burst generator that it reuses are counted with the precoder
cov_report_jev = $(PYTHON) dv/coverage/cov_report.py --root $(ROOT) --out $(COV_DIR) --runs "$(COV_JEV_RUNS)" \
	  --top-runs "$(COV_JEV_TOP_RUNS)" --only rtl/jev/ --unit-depth 2 --name jev --shared-build jev-build \
	  --job-line ': status (0x[0-9a-fA-F]{8}), ' --exclusions dv/coverage/exclusions_jev.txt \
	  --cover-points dv/coverage/cover_points_jev.txt > $(COV_DIR)/report-jev.txt; report_jev=$$?; \
	echo; echo "Jacobi engine"; cat $(COV_DIR)/report-jev.txt

coverage:
	rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	$(MAKE) --no-print-directory -k -j$(COV_JOBS) coverage-runs; runs=$$?; \
	$(cov_report); $(cov_report_jev); \
	if [ $$runs -ne 0 ] || [ $$report -ne 0 ] || [ $$report_jev -ne 0 ]; then echo "coverage: failed, see $(COV_DIR)"; exit 1; fi

# the engine alone
coverage-jev:
	rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	$(MAKE) --no-print-directory -k -j$(COV_JOBS) coverage-runs-jev; runs=$$?; \
	$(cov_report_jev); \
	if [ $$runs -ne 0 ] || [ $$report_jev -ne 0 ]; then echo "coverage: failed, see $(COV_DIR)"; exit 1; fi

# the runs of make ci, which start in a fresh tree from the jobs of that make
ci-coverage: coverage-runs
	@$(cov_report); $(cov_report_jev); \
	if [ $$report -ne 0 ] || [ $$report_jev -ne 0 ]; then echo "coverage: failed, see $(COV_DIR)"; exit 1; fi
