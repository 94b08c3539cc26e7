JDMA_SOURCES = +incdir+$(ROOT)/rtl/include -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/jev/dma/dma.f \
  -F $(ROOT)/rtl/jev/ctl/ctl.f -F $(ROOT)/dv/checkers/jctl/jctl.f -F $(ROOT)/dv/checkers/jdma/jdma.f \
  $(ROOT)/dv/unit/jdma/tb_jdma.v

UNIT_TESTS += test-jdma
TEST_FOLDERS += $(ROOT)/build/jdma
.PHONY: test-jdma
test-jdma:
	$(call sim_cocotb,$(ROOT)/build/jdma,tb_jdma,$(JDMA_SOURCES),test_jdma,$(ROOT)/dv/unit/jdma)

# the same tests with the store started from random state
UNIT_TESTS += test-jdma-random
TEST_FOLDERS += $(ROOT)/build/jdma-random
.PHONY: test-jdma-random
test-jdma-random:
	$(call sim_cocotb,$(ROOT)/build/jdma-random,tb_jdma,$(JDMA_SOURCES),test_jdma,$(ROOT)/dv/unit/jdma,$(call sim_random_state,ust_jdma_store,3))
