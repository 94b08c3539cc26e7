JANG_SOURCES = -F $(ROOT)/rtl/lib/lib.f $(ROOT)/rtl/jev/ust_jev_mul.v -F $(ROOT)/rtl/jev/ang/ang.f -F $(ROOT)/dv/checkers/jang/jang.f

UNIT_TESTS += test-jang
TEST_FOLDERS += $(ROOT)/build/jang
.PHONY: test-jang
test-jang:
	$(call sim_cocotb,$(ROOT)/build/jang,ust_jang,+incdir+$(ROOT)/rtl/include $(JANG_SOURCES),test_jang,$(ROOT)/dv/unit/jang)
