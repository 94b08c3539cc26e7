USER_TB_FILES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f \
  -F $(ROOT)/rtl/user/user.f -F $(ROOT)/dv/checkers/user/user.f

UNIT_TESTS += test-user test-user-small
TEST_FOLDERS += $(ROOT)/build/user/large $(ROOT)/build/user/small
.PHONY: test-user test-user-small
test-user:
	$(call sim_cocotb,$(ROOT)/build/user/large,ust_user,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(USER_TB_FILES),test_user,$(ROOT)/dv/unit/user:$(ROOT)/dv/model)

test-user-small:
	$(call sim_cocotb,$(ROOT)/build/user/small,ust_user,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(USER_TB_FILES),test_user,$(ROOT)/dv/unit/user:$(ROOT)/dv/model)
