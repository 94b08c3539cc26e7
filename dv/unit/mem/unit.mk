MEM_SOURCES = -F $(ROOT)/rtl/lib/lib.f -F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f \
  -F $(ROOT)/rtl/mem/mem.f -F $(ROOT)/dv/checkers/mem/mem.f

UNIT_TESTS += test-mem test-mem-small
TEST_FOLDERS += $(addprefix $(ROOT)/build/mem/,ram large small)
.PHONY: test-mem test-mem-small
test-mem:
	$(call sim_cocotb,$(ROOT)/build/mem/ram,tb_ram,-F $(ROOT)/rtl/ram/ram.f -F $(ROOT)/rtl/ram/sim/sim.f $(ROOT)/dv/unit/mem/tb_ram.v,test_ram,$(ROOT)/dv/unit/mem)
	$(call sim_cocotb,$(ROOT)/build/mem/large,ust_mem,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/large $(MEM_SOURCES),test_mem,$(ROOT)/dv/unit/mem:$(ROOT)/dv/model)

test-mem-small:
	$(call sim_cocotb,$(ROOT)/build/mem/small,ust_mem,+incdir+$(ROOT)/rtl/include +incdir+$(ROOT)/rtl/build/small $(MEM_SOURCES),test_mem,$(ROOT)/dv/unit/mem:$(ROOT)/dv/model)
