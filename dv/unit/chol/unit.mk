CHOL_SOURCES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f \
  -F $(ROOT)/rtl/chol/chol.f -F $(ROOT)/dv/checkers/chol/chol.f $(ROOT)/dv/unit/chol/tb_chol.v

UNIT_TESTS += test-chol test-chol-small
TEST_FOLDERS += $(ROOT)/build/chol $(ROOT)/build/chol-small
.PHONY: test-chol test-chol-small
test-chol:
	$(call sim_cocotb,$(ROOT)/build/chol,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(CHOL_SOURCES),test_chol,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model)

test-chol-small:
	$(call sim_cocotb,$(ROOT)/build/chol-small,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(CHOL_SOURCES),test_chol,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model)

UNIT_TESTS += test-chol-review test-chol-review-small
TEST_FOLDERS += $(ROOT)/build/chol-review $(ROOT)/build/chol-review-small
.PHONY: test-chol-review test-chol-review-small
test-chol-review:
	$(call sim_cocotb,$(ROOT)/build/chol-review,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(CHOL_SOURCES),test_chol_review,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model,$(call sim_random_state,ust_chol_slots,5))

test-chol-review-small:
	$(call sim_cocotb,$(ROOT)/build/chol-review-small,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(CHOL_SOURCES),test_chol_review,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model,$(call sim_random_state,ust_chol_slots,6))

UNIT_TESTS += test-chol-timing test-chol-timing-small
TEST_FOLDERS += $(ROOT)/build/chol-timing $(ROOT)/build/chol-timing-small
.PHONY: test-chol-timing test-chol-timing-small
test-chol-timing:
	$(call sim_cocotb,$(ROOT)/build/chol-timing,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(CHOL_SOURCES),test_chol_timing,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model)

test-chol-timing-small:
	$(call sim_cocotb,$(ROOT)/build/chol-timing-small,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(CHOL_SOURCES),test_chol_timing,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model)
