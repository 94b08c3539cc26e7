CHOL_SOURCES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f \
  -F $(ROOT)/rtl/chol/chol.f -F $(ROOT)/dv/checkers/chol/chol.f $(ROOT)/dv/unit/chol/tb_chol.v

UNIT_TESTS += test-chol test-chol-small
.PHONY: test-chol test-chol-small
test-chol:
	$(call sim_cocotb,$(ROOT)/build/chol,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(CHOL_SOURCES),test_chol,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model)

test-chol-small:
	$(call sim_cocotb,$(ROOT)/build/chol-small,tb_chol,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(CHOL_SOURCES),test_chol,$(ROOT)/dv/unit/chol:$(ROOT)/dv/model)
