# what is laid out, each with its top, file list, core utilization and gate-level test, and what is
# only synthesized and run at gate level; PNR_LATENCY_MIN_ and PNR_LATENCY_MAX_ give the source
# latency in ps of the clock that times an entry's ports, zero unless set

PNR_LAYOUTS := pwr ctl dma mac mem user chol mac-large mem-large user-large chol-large
PNR_NETLISTS := top
PNR_DENSITY ?= 0.65

PNR_TOP_pwr := ust_pwr
PNR_LIST_pwr := rtl/ust_large.f
PNR_UTILIZATION_pwr := 50
PNR_TEST_pwr := dv/unit/pwr test_pwr test_scale$$
PNR_CONTROL_pwr := pwr_chol_start pwr_done pwr_scale_done pwr_scale_run pwr_scale_split

PNR_TOP_ctl := ust_ctl
PNR_LIST_ctl := rtl/ust_large.f
PNR_UTILIZATION_ctl := 50
PNR_TEST_ctl := dv/unit/ctl test_ctl_netlist test_registers_and_queue
PNR_PLUSARGS_ctl := +ust_build=large
PNR_CONTROL_ctl := s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid irq \
  ctl_phase ctl_dma_rd_start ctl_dma_wr_start ctl_mem_vexp_clear ctl_mac_start ctl_user_start \
  ctl_pwr_start ctl_pwr_scale_start

PNR_TOP_dma := ust_dma
PNR_LIST_dma := rtl/ust_large.f
# the die of ust_dma is sized by its 5,700 pins, which need about 550 um of edge, not by its cells
PNR_UTILIZATION_dma := 15
PNR_TEST_dma := dv/unit/dma test_dma test_mixed
PNR_CONTROL_dma := m_axi_arvalid m_axi_rready m_axi_awvalid m_axi_wvalid m_axi_bready \
  dma_rd_done dma_rd_err dma_wr_done dma_wr_err dma_desc_valid dma_mem_req dma_mem_we dma_memr_req

# the lane array at the small build's constants, the smallest set its testbench runs
PNR_TOP_mac := ust_mac
PNR_LIST_mac := rtl/ust_small.f
PNR_UTILIZATION_mac := 50
PNR_TEST_mac := dv/unit/mac test_mac test_hv_full_size
PNR_CONTROL_mac := mac_done mac_mema_req mac_mems_req mac_memw_req mac_memw_we mac_t_req mac_x_req

# banked memories at the small build's constants, with their RAM macros and data outputs only
PNR_TOP_mem := ust_mem
PNR_LIST_mem := rtl/ust_small.f
PNR_UTILIZATION_mem := 40
PNR_TEST_mem := dv/unit/mem test_mem test_random_traffic
PNR_CONTROL_mem :=

# receive filter and weight update at the small build, standard cells only
PNR_TOP_user := ust_user
PNR_LIST_user := rtl/ust_small.f
PNR_UTILIZATION_user := 50
PNR_TEST_user := dv/gates test_user_netlist test_two_iterations
PNR_CONTROL_user := user_mem_req user_done

# solver at the small build, with its register-file macros
PNR_TOP_chol := ust_chol
PNR_LIST_chol := rtl/ust_small.f
PNR_UTILIZATION_chol := 40
PNR_TEST_chol := dv/unit/chol test_chol test_round_sweep
PNR_CONTROL_chol := chol_ready chol_done chol_mem_req chol_d_req

# the four largest units again at the large build's constants, from the same config and constraints
PNR_TOP_mac-large := ust_mac
PNR_LIST_mac-large := rtl/ust_large.f
PNR_UTILIZATION_mac-large := 50
PNR_TEST_mac-large := $(PNR_TEST_mac)
PNR_CONTROL_mac-large := $(PNR_CONTROL_mac)
PNR_LATENCY_MIN_mac-large := 575
PNR_LATENCY_MAX_mac-large := 589

PNR_TOP_mem-large := ust_mem
PNR_LIST_mem-large := rtl/ust_large.f
PNR_UTILIZATION_mem-large := 40
PNR_TEST_mem-large := $(PNR_TEST_mem)
PNR_CONTROL_mem-large :=
PNR_LATENCY_MIN_mem-large := 540
PNR_LATENCY_MAX_mem-large := 915

PNR_TOP_user-large := ust_user
PNR_LIST_user-large := rtl/ust_large.f
PNR_UTILIZATION_user-large := 50
PNR_TEST_user-large := $(PNR_TEST_user)
PNR_CONTROL_user-large := $(PNR_CONTROL_user)
# not yet measured on this entry, so the range of mac-large, the nearest tree of standard cells only
PNR_LATENCY_MIN_user-large := 575
PNR_LATENCY_MAX_user-large := 589

PNR_TOP_chol-large := ust_chol
PNR_LIST_chol-large := rtl/ust_large.f
PNR_UTILIZATION_chol-large := 40
PNR_TEST_chol-large := $(PNR_TEST_chol)
PNR_CONTROL_chol-large := $(PNR_CONTROL_chol)
PNR_LATENCY_MIN_chol-large := 572
PNR_LATENCY_MAX_chol-large := 595

# the whole small build, synthesized and run at gate level but not laid out; the test takes the
# top-level testbench from dv/top
PNR_TOP_top := ust_top
PNR_LIST_top := rtl/ust_small.f
PNR_TEST_top := dv/top test_top_netlist test_smallest_job
PNR_CONTROL_top := s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid \
  m_axi_awvalid m_axi_wvalid m_axi_bready m_axi_arvalid m_axi_rready irq
