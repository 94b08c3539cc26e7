UNIT_TESTS += test-ctl
TEST_FOLDERS += $(addprefix $(ROOT)/build/ctl/,large small random)
.PHONY: test-ctl
CTL_UNIT_SRC = +incdir+$(ROOT)/rtl/include -F $(ROOT)/rtl/ctl/ctl.f -F $(ROOT)/dv/checkers/ctl/ctl.f
CTL_UNIT_PATH = $(ROOT)/dv/unit/ctl
test-ctl:
	$(call sim_cocotb,$(ROOT)/build/ctl/large,ust_ctl,+incdir+$(ROOT)/rtl/build/large $(CTL_UNIT_SRC),test_ctl,$(CTL_UNIT_PATH),+ust_build=large)
	$(call sim_cocotb,$(ROOT)/build/ctl/small,ust_ctl,+incdir+$(ROOT)/rtl/build/small $(CTL_UNIT_SRC),test_ctl,$(CTL_UNIT_PATH),+ust_build=small)
	$(call sim_cocotb,$(ROOT)/build/ctl/random,ust_ctl,+incdir+$(ROOT)/rtl/build/small $(CTL_UNIT_SRC),test_ctl,$(CTL_UNIT_PATH),+ust_build=small --two-state=random:7 --two-state-module ust_ctl)
