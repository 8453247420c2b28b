# Deviation detector: clk_ref part with its model, and the lost clk_ref check in clk_sys
DETECTOR_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_snap_if.sv rtl/wtb_ref_stat_if.sv \
	rtl/wtb_regfile.sv rtl/wtb_det_check.sv rtl/wtb_detector.sv \
	rtl/chk/wtb_det_check_chk.sv rtl/chk/wtb_detector_chk.sv
DETECTOR_SRCS := dv/unit/detector/det_tb_pkg.sv dv/unit/detector/tb_detector.sv
DETECTOR_VFLAGS := -MAKEFLAGS OPT_FAST=-O2

TESTS += detector_directed
detector_directed_TOP    := tb_detector
detector_directed_SRCS   := $(DETECTOR_SRCS)
detector_directed_RTL    := $(DETECTOR_RTL)
detector_directed_ARGS   := +seed=11 +test=directed
detector_directed_VFLAGS := $(DETECTOR_VFLAGS)

TESTS += detector_targets
detector_targets_TOP    := tb_detector
detector_targets_SRCS   := $(DETECTOR_SRCS)
detector_targets_RTL    := $(DETECTOR_RTL)
detector_targets_ARGS   := +seed=7 +test=targets +fast_runs=16 +slow_runs=8 +random_runs=200 +windows=10000
detector_targets_VFLAGS := $(DETECTOR_VFLAGS)

TESTS += lost_ref
lost_ref_TOP    := tb_lost_ref
lost_ref_SRCS   := dv/common/wtb_seed_pkg.sv dv/unit/detector/tb_lost_ref.sv
lost_ref_RTL    := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_tick_if.sv rtl/wtb_lost_ref.sv \
	rtl/chk/wtb_lost_ref_chk.sv
lost_ref_ARGS   := +seed=3

# Figures of the detection and lost-clock targets, as measured by the three tests
.PHONY: detector-targets detector-stats
detector-targets: $(addprefix $(BUILD_DIR)/results/,detector_directed.res detector_targets.res lost_ref.res)
	@grep -h '^TARGET' $(LOGS)/detector_targets.log $(LOGS)/detector_directed.log $(LOGS)/lost_ref.log
	@for r in $^; do grep -q '^PASS' $$r || { echo "FAIL $$r: $$(cat $$r)"; exit 1; }; done
	@! grep -h '^TARGET' $(LOGS)/detector_targets.log $(LOGS)/detector_directed.log $(LOGS)/lost_ref.log | grep -q MISSED

# Longer statistical run of the detection targets (about 30 minutes of processor time), not part
# of make test
detector-stats:
	$(MAKE) --no-print-directory TEST_TIMEOUT=$(LONG_TIMEOUT) \
	  detector_targets_ARGS="+seed=8 +test=targets +fast_runs=100 +slow_runs=50 +random_runs=2000 +windows=100000 +max_cycles=2000000000" \
	  detector-targets

TESTS += detector_reload
detector_reload_TOP    := tb_detector
detector_reload_SRCS   := $(DETECTOR_SRCS)
detector_reload_RTL    := $(DETECTOR_RTL)
detector_reload_ARGS   := +seed=12 +test=reload
detector_reload_VFLAGS := $(DETECTOR_VFLAGS)

# Phase sum at its upper limit. The lower limit takes 32,769 counted slots (about 34 million
# cycles), so make detector-phase-low runs it by hand, outside make test.
TESTS += detector_phase
detector_phase_TOP    := tb_det_phase
detector_phase_SRCS   := dv/unit/detector/tb_det_phase.sv
detector_phase_RTL    := $(DETECTOR_RTL)
detector_phase_ARGS   :=
detector_phase_VFLAGS := $(DETECTOR_VFLAGS)

.PHONY: detector-phase-low
detector-phase-low:
	$(MAKE) --no-print-directory TEST_TIMEOUT=$(LONG_TIMEOUT) \
	  detector_phase_ARGS="+negative_slots=32772" test-detector_phase

# Lost clk_sys check from the activity code in clk_sys to fault 0, under clk_ref gaps and
# clk_sys stops
TESTS += lost_sys
lost_sys_TOP    := tb_lost_sys
lost_sys_SRCS   := dv/common/wtb_osc.sv dv/unit/detector/tb_lost_sys.sv
lost_sys_RTL    := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_tick_if.sv rtl/wtb_snap_if.sv \
	rtl/wtb_ref_stat_if.sv rtl/wtb_sync.sv rtl/wtb_code_sync.sv rtl/wtb_reset_sync.sv \
	rtl/wtb_event_bridge.sv rtl/wtb_tick_bridge.sv rtl/wtb_snap_bridge.sv rtl/wtb_lost_ref.sv \
	rtl/wtb_regfile.sv rtl/wtb_det_check.sv rtl/wtb_detector.sv \
	rtl/chk/wtb_event_bridge_chk.sv rtl/chk/wtb_tick_bridge_chk.sv rtl/chk/wtb_snap_bridge_chk.sv \
	rtl/chk/wtb_lost_ref_chk.sv rtl/chk/wtb_det_check_chk.sv rtl/chk/wtb_detector_chk.sv
lost_sys_ARGS   := +seed=9
lost_sys_VFLAGS := --timescale 1ns/1ps --no-sched-zero-delay

TESTS += detector_rephase
detector_rephase_TOP    := tb_detector
detector_rephase_SRCS   := $(DETECTOR_SRCS)
detector_rephase_RTL    := $(DETECTOR_RTL)
detector_rephase_ARGS   := +seed=13 +test=rephase
detector_rephase_VFLAGS := $(DETECTOR_VFLAGS)
