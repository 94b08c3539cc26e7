UNIT_TESTS += test-lib
TEST_FOLDERS += $(ROOT)/build/lib
.PHONY: test-lib
test-lib:
	$(call sim_cocotb,$(ROOT)/build/lib,tb_lib,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large -F $(ROOT)/rtl/lib/lib.f $(ROOT)/dv/unit/lib/tb_lib.v,test_lib,$(ROOT)/dv/unit/lib:$(ROOT)/dv/model)
