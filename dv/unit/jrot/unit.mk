JROT_SOURCES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f \
  -F $(ROOT)/rtl/jev/mem/mem.f $(ROOT)/rtl/jev/ust_jev_mul.v -F $(ROOT)/rtl/jev/rot/rot.f -F $(ROOT)/rtl/jev/seq/seq.f \
  -F $(ROOT)/dv/checkers/jmem/jmem.f -F $(ROOT)/dv/checkers/jseq/jseq.f -F $(ROOT)/dv/checkers/jrot/jrot.f \
  $(ROOT)/dv/unit/jrot/tb_jcore.v

# the sweep of every size takes about six minutes, so it runs as a target of its own
UNIT_TESTS += test-jrot test-jrot-order
TEST_FOLDERS += $(ROOT)/build/jrot $(ROOT)/build/jrot-order
.PHONY: test-jrot test-jrot-order
test-jrot: export COCOTB_TEST_FILTER = ^(?!.*test_order_every_size)
# the three units start from random state, so that none relies on initial values
test-jrot:
	$(call sim_cocotb,$(ROOT)/build/jrot,tb_jcore,+incdir+$(ROOT)/rtl/include $(JROT_SOURCES),test_jrot,$(ROOT)/dv/unit/jrot,$(call sim_random_state,ust_jseq,8) $(call sim_random_state,ust_jrot,8) $(call sim_random_state,ust_jmem,8))

test-jrot-order: export COCOTB_TEST_FILTER = .*test_order_every_size
test-jrot-order:
	$(call sim_cocotb,$(ROOT)/build/jrot-order,tb_jcore,+incdir+$(ROOT)/rtl/include $(JROT_SOURCES),test_jrot,$(ROOT)/dv/unit/jrot)
