JROT_SOURCES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f \
  -F $(ROOT)/rtl/jev/mem/mem.f -F $(ROOT)/rtl/jev/rot/rot.f -F $(ROOT)/rtl/jev/seq/seq.f \
  -F $(ROOT)/dv/checkers/jmem/jmem.f -F $(ROOT)/dv/checkers/jseq/jseq.f -F $(ROOT)/dv/checkers/jrot/jrot.f \
  $(ROOT)/dv/unit/jrot/tb_jcore.v

UNIT_TESTS += test-jrot
.PHONY: test-jrot
test-jrot:
	$(call sim_cocotb,$(ROOT)/build/jrot,tb_jcore,+incdir+$(ROOT)/rtl/include $(JROT_SOURCES),test_jrot,$(ROOT)/dv/unit/jrot)
