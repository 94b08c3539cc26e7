UNIT_TESTS += test-dma
TEST_FOLDERS += $(ROOT)/build/dma/large $(ROOT)/build/dma/small
.PHONY: test-dma test-dma-large test-dma-small
test-dma: test-dma-large test-dma-small
test-dma-large:
	$(call sim_cocotb,$(ROOT)/build/dma/large,ust_dma,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/dma/dma.f -F $(ROOT)/dv/checkers/dma/dma.f,test_dma,$(ROOT)/dv/unit/dma:$(ROOT)/dv/model)
test-dma-small:
	$(call sim_cocotb,$(ROOT)/build/dma/small,ust_dma,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/dma/dma.f -F $(ROOT)/dv/checkers/dma/dma.f,test_dma,$(ROOT)/dv/unit/dma:$(ROOT)/dv/model)
