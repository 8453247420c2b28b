# Fault unit tests, one scenario of tb_fault each
FAULT_RTL  := rtl/wtb_pkg.sv rtl/wtb_snap_if.sv rtl/wtb_cfg_if.sv rtl/wtb_ref_stat_if.sv \
	rtl/wtb_sync.sv rtl/wtb_regfile.sv rtl/wtb_fault_core.sv rtl/wtb_fault_log.sv \
	rtl/wtb_fault.sv rtl/chk/wtb_fault_chk.sv
FAULT_SRCS := dv/common/wtb_seed_pkg.sv dv/unit/fault/fault_model_pkg.sv dv/unit/fault/tb_fault.sv
FAULT_TESTS := simultaneous flapping w1c log_full log_retire react error_out ext_sync cfg_load

define fault_test
TESTS += fault_$(1)
fault_$(1)_TOP    := tb_fault
fault_$(1)_SRCS   := $$(FAULT_SRCS)
fault_$(1)_RTL    := $$(FAULT_RTL)
fault_$(1)_ARGS   := +test=$(1) +seed=$(2)
fault_$(1)_VFLAGS := -Idv/unit/fault --timescale 1ns/1ps
endef

$(foreach t,$(FAULT_TESTS),$(eval $(call fault_test,$(t),1)))

# Random traffic, two fixed seeds
$(eval $(call fault_test,random,1))
TESTS += fault_random_2
fault_random_2_TOP    := tb_fault
fault_random_2_SRCS   := $(FAULT_SRCS)
fault_random_2_RTL    := $(FAULT_RTL)
fault_random_2_ARGS   := +test=random +seed=2
fault_random_2_VFLAGS := -Idv/unit/fault --timescale 1ns/1ps
