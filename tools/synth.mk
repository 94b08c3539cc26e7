# full-size synthesis of the large build on ASAP7 at the slow corner

SYNTH_TOP ?= ust_top
SYNTH_LIST ?= rtl/ust_large.f
SYNTH_SDC ?= syn/ust_top.sdc
SYNTH_DIR ?= build/synth
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium

# standard cells, RVT unless more thresholds are named (SYNTH_VT="RVT LVT")
SYNTH_VT ?= RVT
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(foreach vt,$(SYNTH_VT),$(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  INVBUF_$(vt)_SS_nldm_220122.lib.gz \
  SIMPLE_$(vt)_SS_nldm_211120.lib.gz \
  AO_$(vt)_SS_nldm_211120.lib.gz \
  OA_$(vt)_SS_nldm_211120.lib.gz \
  SEQ_$(vt)_SS_nldm_220123.lib))

# the platform's DONT_USE_CELLS
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros that the wrappers instantiate, read last because the first library sets the units
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(patsubst %.v,%.lib,$(shell cat rtl/ram/sim/sim.f)))

# a unit synthesized alone has no units below it, and its endpoints form one group
SYNTH_UNITS_ust_top := ust_ctl ust_dma ust_mem ust_mac ust_user ust_chol ust_pwr
SYNTH_UNITS_ust_jev := ust_jctl ust_jdma ust_jmem ust_jseq ust_jrot ust_jang ust_jout
SYNTH_UNITS := $(SYNTH_UNITS_$(SYNTH_TOP))
SYNTH_BLOCKS := ust_fp_add ust_fp_mul ust_fp_mul_split ust_cadd ust_cmul ust_fp_narrow ust_fp_widen ust_bf_to_fp \
  ust_fp_to_bf ust_fp_rsqrt ust_fp_log2 ust_fp_rsqrt_table ust_fp_log2_table

SYNTH_REPORTS = $(SYNTH_TOP).v results.txt cells.txt estimate.txt worst_path.txt design_rules.txt \
  self_check.txt summary.txt

.PHONY: synth synth-jev

# the Jacobi engine at its full size, with the precoder's constraints (its ports are the same)
synth-jev:
	$(MAKE) --no-print-directory synth SYNTH_TOP=ust_jev SYNTH_LIST=rtl/ust_jev.f SYNTH_DIR=build/synth-jev

synth:
	@command -v gatesyn > /dev/null || { echo "synth: gatesyn not found"; exit 1; }
	@test -n "$(FLOW_HOME)" -a -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries under FLOW_HOME"; exit 1; }
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
	  test -f $$lib || { echo "synth: missing library $$lib"; exit 1; }; \
	done
	rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	gatesyn --run-record $(SYNTH_DIR)/run.json tools/synth.tcl \
	  -top $(SYNTH_TOP) -list $(SYNTH_LIST) -sdc $(SYNTH_SDC) -out $(SYNTH_DIR) \
	  -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -reset rst_n \
	  -units "$(SYNTH_UNITS)" -blocks "$(SYNTH_BLOCKS)" -dont_use "$(SYNTH_DONT_USE)" \
	  -libs "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" > $(SYNTH_DIR)/synth.log 2>&1; \
	rc=$$?; echo "synth: run took $$(( $$(date +%s) - start )) s, exit status $$rc"; \
	if [ $$rc -ne 0 ]; then grep -E '^ERROR|^  at ' $(SYNTH_DIR)/synth.log; \
	  echo "synth: failed, see $(SYNTH_DIR)/synth.log"; exit 1; fi
	@for report in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_DIR)/$$report || { echo "synth: missing report $(SYNTH_DIR)/$$report"; exit 1; }; \
	done
	@grep -q '^worst setup slack' $(SYNTH_DIR)/summary.txt || { echo "synth: summary has no slack"; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt
	@grep -E '\[FLOW-04[0-2]\]' $(SYNTH_DIR)/synth.log | sed 's/^Note: \[FLOW-04.\] /layout estimate: /' \
	  || { echo "synth: no layout estimate in the log"; exit 1; }
	@grep -E '^(max_slew|max_capacitance|max_fanout):' $(SYNTH_DIR)/design_rules.txt
