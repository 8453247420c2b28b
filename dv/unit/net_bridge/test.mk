# Network bridge
NET_BRIDGE_RTL := rtl/wtb_pkg.sv rtl/wtb_net_if.sv rtl/wtb_sync.sv rtl/wtb_code_sync.sv \
	rtl/wtb_reset_sync.sv rtl/wtb_net_bridge.sv rtl/chk/wtb_net_bridge_chk.sv
NET_BRIDGE_SRCS := dv/common/wtb_osc.sv dv/common/wtb_seed_pkg.sv dv/unit/net_bridge/tb_net_bridge.sv

NET_BRIDGE_TESTS := net_bridge_nominal_125 net_bridge_nominal_100 net_bridge_nominal_250 \
	net_bridge_jitter_100 net_bridge_jitter_250 net_bridge_stop_125 net_bridge_stop_100 \
	net_bridge_net_reset_125 net_bridge_net_reset_250 net_bridge_ref_reset_125 net_bridge_valid_125
TESTS += $(NET_BRIDGE_TESTS)

$(foreach t,$(NET_BRIDGE_TESTS),$(eval $(t)_TOP := tb_net_bridge))
$(foreach t,$(NET_BRIDGE_TESTS),$(eval $(t)_SRCS := $(NET_BRIDGE_SRCS)))
$(foreach t,$(NET_BRIDGE_TESTS),$(eval $(t)_RTL := $(NET_BRIDGE_RTL)))
$(foreach t,$(NET_BRIDGE_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps --no-sched-zero-delay))

net_bridge_nominal_125_ARGS   := +seed=1 +scenario=nominal +net_mhz=125
net_bridge_nominal_100_ARGS   := +seed=2 +scenario=nominal +net_mhz=100
net_bridge_nominal_250_ARGS   := +seed=3 +scenario=nominal +net_mhz=250
net_bridge_jitter_100_ARGS    := +seed=4 +scenario=jitter +net_mhz=100
net_bridge_jitter_250_ARGS    := +seed=5 +scenario=jitter +net_mhz=250
net_bridge_stop_125_ARGS      := +seed=6 +scenario=stop +net_mhz=125
net_bridge_stop_100_ARGS      := +seed=7 +scenario=stop +net_mhz=100
net_bridge_net_reset_125_ARGS := +seed=8 +scenario=net_reset +net_mhz=125
net_bridge_net_reset_250_ARGS := +seed=9 +scenario=net_reset +net_mhz=250
net_bridge_ref_reset_125_ARGS := +seed=10 +scenario=ref_reset +net_mhz=125
net_bridge_valid_125_ARGS     := +seed=11 +scenario=valid +net_mhz=125
