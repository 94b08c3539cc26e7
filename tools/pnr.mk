# layout of each entry of PNR_LAYOUTS: synthesis, the flow under laypnr, sign-off timing, equivalence
# of the routed netlist and gate-level runs of the synthesized one; each entry of PNR_NETLISTS is
# synthesized and run at gate level only

include syn/pnr/layouts.mk

PNR_DIR ?= $(ROOT)/build/pnr
PNR_THREADS ?= 4
PNR_EQ_BUDGET ?= 1800
# memory budget of the equivalence checker in GB, none unless set
PNR_EQ_MEMORY ?=
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_THREADS) PNR_ROOT=$(ROOT) \
  WORK_HOME=$(PNR_DIR)/$(1) PNR_NAME=$(1) PNR_TOP=$(PNR_TOP_$(1)) \
  PNR_NETLIST=$(PNR_DIR)/$(1)/synth/$(PNR_TOP_$(1)).v \
  PNR_UTILIZATION=$(PNR_UTILIZATION_$(1)) PNR_DENSITY=$(PNR_DENSITY) \
  PNR_LATENCY_MIN=$(PNR_LATENCY_MIN_$(1)) PNR_LATENCY_MAX=$(PNR_LATENCY_MAX_$(1))
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_MACRO_MODELS = $(wildcard $(ROOT)/rtl/ram/sim/*.v)
PNR_ENTRIES = $(PNR_LAYOUTS) $(PNR_NETLISTS)

.PHONY: pnr pnr-entries $(addprefix pnr-,$(PNR_ENTRIES)) $(addprefix pnr-gates-,$(PNR_ENTRIES))

# every entry is tried before the reports are read, so one failure does not hide another
pnr:
	@command -v laypnr > /dev/null && command -v eqcheck > /dev/null && command -v gatesyn > /dev/null \
	  && command -v poppy > /dev/null || { echo "pnr: a tool is missing from PATH"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no flow under FLOW_HOME"; exit 1; }
	-$(MAKE) --no-print-directory -k pnr-entries
	$(PYTHON) syn/pnr/check_reports.py $(foreach name,$(PNR_LAYOUTS),$(PNR_DIR)/$(name)) \
	  $(foreach name,$(PNR_NETLISTS),--no-layout $(PNR_DIR)/$(name))

# one entry at a time, each on PNR_THREADS threads
.NOTPARALLEL: pnr-entries
pnr-entries: $(addprefix pnr-,$(PNR_ENTRIES))

# $(call pnr_step,entry,step,commands): runs the step, records its exit status and wall time
define pnr_step
	@echo "pnr: $(1) $(2)"
	@start=$$(date +%s); ( $(3) ); rc=$$?; \
	  echo "step $(2) exit $$rc seconds $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/$(1)/steps.txt; \
	  if [ $$rc -ne 0 ]; then echo "pnr: $(1) $(2) failed with exit status $$rc"; exit 1; fi
endef

# $(call pnr_cocotb,entry,folder,test module,test filter,python path)
define pnr_cocotb
rm -rf $(2) && mkdir -p $(2) && cd $(2) && \
  COCOTB_TEST_MODULES=$(3) COCOTB_TEST_FILTER=$(4) COCOTB_TOPLEVEL=$(PNR_TOP_$(1)) \
  COCOTB_RANDOM_SEED=1 COCOTB_RESULTS_FILE=results.xml PYTHONPATH=$(5) \
  UST_NETLIST=$(PNR_DIR)/$(1)/synth/$(PNR_TOP_$(1)).v UST_CONTROL_PORTS="$(PNR_CONTROL_$(1))" \
  OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 \
  PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
  GPI_USERS="$$(cocotb-config --libpython);$$($(PYTHON) -m cocotb_tools.config --pygpi-entry-point)" \
  poppy sim $(PNR_DIR)/$(1)/synth/$(PNR_TOP_$(1)).v $(PNR_CELL_MODELS) $(PNR_MACRO_MODELS) \
  --top $(PNR_TOP_$(1)) --timescale 1ns/1ps -nospecify -vpi $$(cocotb-config --lib-name-path vpi icarus) \
  $(PNR_PLUSARGS_$(1)) > sim.log 2>&1 && \
  $(PYTHON) $(ROOT)/dv/check_results.py results.xml > check.txt; rc=$$?; cat check.txt; exit $$rc
endef

# $(call pnr_synthesis,entry,extra options); --needed-arms builds a choice whose arms agree as gates
# that give the agreed bits, where an unreset select would otherwise leave the cells at X in a run
# from power-up while the RTL knows the value (FLOW-064 on the solver's fused multiply-subtract)
define pnr_synthesis
$(call pnr_step,$(1),synthesis,gatesyn --top $(PNR_TOP_$(1)) \
  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) $(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
  --sdc $(SYNTH_SDC) --same-polarity --needed-arms --reset rst_n --threads $(PNR_THREADS) $(2) \
  --stat $(PNR_DIR)/$(1)/synth/cells.txt -o $(PNR_DIR)/$(1)/synth/$(PNR_TOP_$(1)).v \
  -F $(PNR_LIST_$(1)) > $(PNR_DIR)/$(1)/synth/synth.log 2>&1)
endef

# the functional test, and the reset check from X, where every flop starts unknown
define pnr_gate_runs
$(call pnr_step,$(1),gate-test,$(call pnr_cocotb,$(1),$(PNR_DIR)/$(1)/gate-test,$(word 2,$(PNR_TEST_$(1))),$(word 3,$(PNR_TEST_$(1))),$(ROOT)/$(word 1,$(PNR_TEST_$(1))):$(ROOT)/dv/gates:$(ROOT)/dv/model))
$(if $(strip $(PNR_CONTROL_$(1))),$(call pnr_step,$(1),reset-known,$(call pnr_cocotb,$(1),$(PNR_DIR)/$(1)/reset-known,test_reset_known,test_reset_known,$(ROOT)/dv/gates)),echo "skip reset-known: no control outputs" >> $(PNR_DIR)/$(1)/steps.txt)
endef

$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%:
	rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	@echo "layout $* top $(PNR_TOP_$*) list $(PNR_LIST_$*)" > $(PNR_DIR)/$*/steps.txt
	$(call pnr_synthesis,$*,--stages $(PNR_DIR)/$*/eq/in/stages)
	$(call pnr_step,$*,layout,cd $(PNR_DIR)/$* && $(call PNR_FLOW,$*) > flow.log 2>&1)
	$(call pnr_step,$*,signoff,cd $(PNR_DIR)/$* && $(call PNR_FLOW,$*) run \
	  RUN_SCRIPT=$(ROOT)/syn/pnr/signoff.tcl PNR_SIGNOFF=$(PNR_DIR)/$*/signoff.txt > signoff.log 2>&1)
	$(call pnr_step,$*,reference,gatesyn ref --top $(PNR_TOP_$*) \
	  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) -o $(PNR_DIR)/$*/eq/in/ref.v \
	  --findings $(PNR_DIR)/$*/eq/findings.txt -F $(PNR_LIST_$*) > $(PNR_DIR)/$*/eq/ref.log 2>&1)
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/routed.v
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$*)'"; \
	  printf "liberty_files: [%s]\n" "$$(printf "'%s', " $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) | sed 's/, $$//')"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	  $(if $(PNR_EQ_MEMORY),echo "budget_rss_gb: $(PNR_EQ_MEMORY)";) \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(PNR_DIR)/$*/eq/job.yaml
	$(call pnr_step,$*,equivalence,cd $(PNR_DIR)/$*/eq && eqcheck --config job.yaml > run.log 2>&1; \
	  rc=$$?; tail -n 1 run.log; exit $$rc)
	$(call pnr_gate_runs,$*)

# synthesis and the gate-level runs alone; pnr-gates-NAME also serves a layout entry whose layout
# is run elsewhere, and its folder then fails the layout check until pnr-NAME has run
$(addprefix pnr-,$(PNR_NETLISTS)) $(addprefix pnr-gates-,$(PNR_ENTRIES)): pnr-%:
	rm -rf $(PNR_DIR)/$(patsubst gates-%,%,$*) && mkdir -p $(PNR_DIR)/$(patsubst gates-%,%,$*)/synth
	@echo "netlist $(patsubst gates-%,%,$*) top $(PNR_TOP_$(patsubst gates-%,%,$*)) list $(PNR_LIST_$(patsubst gates-%,%,$*))" \
	  > $(PNR_DIR)/$(patsubst gates-%,%,$*)/steps.txt
	$(call pnr_synthesis,$(patsubst gates-%,%,$*))
	$(call pnr_gate_runs,$(patsubst gates-%,%,$*))
