# formal proofs, each sby task run in parallel under build/formal
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(ROOT)/build/formal
FORMAL_JOBS ?= $(shell nproc)

# sby file, task and what a pass means
FORMAL_TASKS := \
  ust_ctl_fifo:queue:induction \
  ust_ctl_fifo:comp:induction \
  ust_ctl_fifo:small:induction \
  ust_ctl_fifo:queue_cover:cover \
  ust_ctl_fifo:jqueue:induction \
  ust_ctl_fifo:jcomp:induction \
  ust_jctl:prove:induction \
  ust_jctl:cover:cover \
  ust_jdma_wlen:prove:induction \
  ust_jdma_wlen:beats:induction \
  ust_jdma_wlen:cover:cover \
  ust_jdma_from_bf:prove:induction \
  ust_fp_mul_split:prove:induction \
  ust_jseq:prove:induction \
  ust_jseq:cover:cover \
  ust_ctl:prove:induction \
  ust_ctl:cover:cover \
  ust_dma_burst:safety:induction \
  ust_dma_burst:progress:induction \
  ust_dma:read:bounded-21 \
  ust_dma:write:bounded-18 \
  ust_dma:both:bounded-18 \
  ust_dma:read_cover:cover \
  ust_dma:write_cover:cover \
  ust_dma:both_cover:cover \
  ust_mac:bmc:bounded-34 \
  ust_mac:cover:cover

FORMAL_TARGETS := $(addprefix formal-task-,$(subst :,.,$(FORMAL_TASKS)))

.PHONY: formal formal-mutants $(FORMAL_TARGETS)

formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(FORMAL_TARGETS)
	@echo "formal: all $(words $(FORMAL_TASKS)) tasks passed"

# sby exits non-zero on a failed, errored or undecided task, which fails the target
$(FORMAL_TARGETS): formal-task-%:
	@set -- $(subst ., ,$*); \
	mkdir -p $(FORMAL_BUILD); \
	if (cd $(FORMAL_DIR) && sby -f $$1.sby -d $(FORMAL_BUILD)/$$1_$$2 $$2) \
	    > $(FORMAL_BUILD)/$$1_$$2.log 2>&1; then \
	  case $$3 in \
	    induction) echo "formal: $$1 $$2 passed, proved by k-induction" ;; \
	    cover) echo "formal: $$1 $$2 passed, every cover reached" ;; \
	    bounded-*) echo "formal: $$1 $$2 passed, bounded to depth $${3#bounded-}" ;; \
	  esac; \
	else \
	  grep -E "failed assertion|unreached cover|DONE" $(FORMAL_BUILD)/$$1_$$2.log; \
	  echo "formal: $$1 $$2 FAILED, see build/formal/$$1_$$2.log"; \
	  exit 1; \
	fi

# deliberate test bugs, each planted in a copy of the tree under build/formal-mutants
formal-mutants:
	$(PYTHON) $(FORMAL_DIR)/run_mutants.py
