PYTHON ?= python3
ROOT := $(CURDIR)
.DEFAULT_GOAL := all
BUILDS := large small

# Verilator's models are compiled by clang, which precompiles the header of the top-level model
# in seconds where GCC 12 took over ten minutes. Clang reads its own header with -include-pch.
VERILATOR_CXX ?= clang++-14
VERILATOR_CXX_ARGS = CXX=$(VERILATOR_CXX) LINK=$(VERILATOR_CXX) \
  $(if $(findstring clang,$(VERILATOR_CXX)),CFG_GCH_IF_CLANG=.gch CFG_CXXFLAGS_PCH_I=-include-pch \
  USER_CPPFLAGS=-Wno-unknown-warning-option)

include tools/sim.mk
include tools/elab.mk

UNIT_TESTS :=
TOP_TESTS :=
TEST_FOLDERS :=
include $(sort $(wildcard dv/unit/*/unit.mk))
include $(sort $(wildcard dv/top/*.mk))
include $(wildcard dv/coverage/coverage.mk dv/formal/formal.mk dv/accuracy/accuracy.mk)
include $(wildcard dv/jev/jev.mk)

.PHONY: all check ci ci-formal ci-results lint elab test mutants mutants-precoder mutants-jev mutants-prove \
  mutants-prove-precoder mutants-prove-jev clean $(addprefix lint-,$(BUILDS)) \
  $(addprefix elab-,$(BUILDS)) lint-jev elab-jev

all: check

check: lint test elab

include tools/synth.mk
include tools/pnr.mk

# lint on each shipped build
lint: $(addprefix lint-,$(BUILDS)) lint-jev

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module ust_top rtl/lint.vlt \
	  -F rtl/ust_$*.f -F rtl/ram/sim/sim.f
	slang --quiet --top ust_top -F rtl/ust_$*.f -F rtl/ram/sim/sim.f
	@echo "lint: ust_$* passed"

# the Jacobi engine, a block of its own with one build
lint-jev:
	verilator --lint-only -Wall --top-module ust_jev rtl/lint.vlt -F rtl/ust_jev.f -F rtl/ram/sim/sim.f
	slang --quiet --top ust_jev -F rtl/ust_jev.f -F rtl/ram/sim/sim.f
	@echo "lint: ust_jev passed"

# whole design through the synthesis reader
elab: $(addprefix elab-,$(BUILDS)) elab-jev

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call check_team_tools)
	$(call gate_elab,$(ROOT)/build/elab-$*,ust_top,$(ROOT)/rtl/ust_$*.f,$(wildcard $(ROOT)/rtl/ram/sim/*.v))

elab-jev:
	$(call check_team_tools)
	$(call gate_elab,$(ROOT)/build/elab-jev,ust_jev,$(ROOT)/rtl/ust_jev.f,$(wildcard $(ROOT)/rtl/ram/sim/*.v))

# The closing count reads the results file of every folder that the targets above write, and no
# other, so that a folder left by an earlier run of another target is never counted. A missing
# file fails the count.
test: $(UNIT_TESTS) $(TOP_TESTS)
	$(PYTHON) dv/check_results.py $(addsuffix /results.xml,$(TEST_FOLDERS))

# Every row of both tables, each deliberate test bug on a copy of the tree: test runs, and the
# proofs of the proved rows and of the open rows that have one. Under a parallel make each run
# takes one of its jobs, and a proof one more for each further job of its own. A run shares the
# machine with the rest of CI, where a unit test can take several times its time alone, so each
# run is given 30 minutes.
mutants: mutants-precoder mutants-jev

mutants-precoder mutants-jev: mutants-%:
	$(PYTHON) dv/mutants/mutants.py --block $* run --timeout 1800

# Every check of CI runs in one make, so that they share one pool of jobs. Prerequisites start in
# the order listed, so the longest runs are named first, the engine's among them.
CI_LONGEST := coverage-build-jev coverage-build-top-small mutants-jev test-top-verilator \
  mutants-precoder test-jrot-order coverage-run-jrot test-review-case1 test-review-case2 \
  test-review-case3 $(TOP_PARTS) $(JEV_PARTS) test-review $(SYSTEM_PARTS) \
  formal-task-ust_dma.both.bounded-18 formal-task-ust_dma.read.bounded-21 \
  formal-task-ust_dma.write.bounded-18 formal-task-ust_mac.bmc.bounded-34 \
  formal-task-ust_dma_burst.progress.induction

ci: $(CI_LONGEST) test lint elab ci-formal ci-coverage

ci-formal: $(FORMAL_TARGETS)
	@echo "formal: all $(words $(FORMAL_TASKS)) tasks passed"

# the closing count of CI over the tests of make test and the coverage runs, read after make ci
ci-results:
	@$(PYTHON) dv/check_results.py $(addsuffix /results.xml,$(TEST_FOLDERS)) $(COV_RESULTS)

# the proofs of the proved rows of both tables alone
mutants-prove: mutants-prove-precoder mutants-prove-jev

mutants-prove-precoder mutants-prove-jev: mutants-prove-%:
	$(PYTHON) dv/mutants/mutants.py --block $* run --prove

clean:
	rm -rf build
