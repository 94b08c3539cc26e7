PWR_TB_FILES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/pwr/pwr.f -F $(ROOT)/dv/checkers/pwr/pwr.f

UNIT_TESTS += test-pwr test-pwr-small
TEST_FOLDERS += $(ROOT)/build/pwr/large $(ROOT)/build/pwr/small
.PHONY: test-pwr test-pwr-small
test-pwr:
	$(call sim_cocotb,$(ROOT)/build/pwr/large,ust_pwr,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(PWR_TB_FILES),test_pwr,$(ROOT)/dv/unit/pwr:$(ROOT)/dv/model)

test-pwr-small:
	$(call sim_cocotb,$(ROOT)/build/pwr/small,ust_pwr,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(PWR_TB_FILES),test_pwr,$(ROOT)/dv/unit/pwr:$(ROOT)/dv/model)
