UNIT_TESTS += test-mac test-mac-small
TEST_FOLDERS += $(ROOT)/build/mac $(ROOT)/build/mac-small
MAC_TB_FILES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/mac/mac.f -F $(ROOT)/dv/checkers/mac/mac.f
.PHONY: test-mac test-mac-small
test-mac:
	$(call sim_cocotb,$(ROOT)/build/mac,ust_mac,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(MAC_TB_FILES),test_mac,$(ROOT)/dv/unit/mac:$(ROOT)/dv/model)
test-mac-small:
	$(call sim_cocotb,$(ROOT)/build/mac-small,ust_mac,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(MAC_TB_FILES),test_mac,$(ROOT)/dv/unit/mac:$(ROOT)/dv/model)
