# Discipline servo, closed loop with oscillator and secondary models
SERVO_RTL := rtl/wtb_pkg.sv rtl/wtb_cfg_if.sv rtl/wtb_ref_stat_if.sv rtl/wtb_regfile.sv \
	rtl/wtb_trim_hist.sv rtl/wtb_servo.sv rtl/chk/wtb_servo_chk.sv
SERVO_TESTS := servo_lock servo_lock_neg servo_track servo_gains servo_clamp servo_hold_slow \
	servo_hold_noise servo_hold_fast servo_hold_fast_settled servo_hold_ramp servo_hold_fast_only \
	servo_case3 servo_case6 servo_feedforward servo_feedforward_neg servo_clip servo_manual \
	servo_distrust_hold

TESTS += $(SERVO_TESTS)

$(foreach t,$(SERVO_TESTS),$(eval $(t)_TOP := tb_servo))
$(foreach t,$(SERVO_TESTS),$(eval $(t)_SRCS := dv/unit/servo/tb_servo.sv))
$(foreach t,$(SERVO_TESTS),$(eval $(t)_RTL := $(SERVO_RTL)))
$(foreach t,$(SERVO_TESTS),$(eval $(t)_VFLAGS := --timescale 1ns/1ps))

servo_lock_ARGS        := +seed=41 +scenario=lock
servo_lock_neg_ARGS    := +seed=42 +scenario=lock_neg
servo_track_ARGS       := +seed=43 +scenario=track
servo_gains_ARGS       := +seed=52 +scenario=gains
servo_clamp_ARGS       := +seed=44 +scenario=clamp
servo_hold_slow_ARGS   := +seed=45 +scenario=hold_slow
servo_hold_noise_ARGS  := +seed=55 +scenario=hold_noise
servo_hold_fast_ARGS   := +seed=46 +scenario=hold_fast
servo_hold_fast_only_ARGS := +seed=53 +scenario=hold_fast_only
servo_hold_fast_settled_ARGS := +seed=56 +scenario=hold_fast_settled
servo_hold_ramp_ARGS   := +seed=57 +scenario=hold_ramp
servo_case3_ARGS       := +seed=47 +scenario=case3
servo_case6_ARGS       := +seed=48 +scenario=case6
servo_feedforward_ARGS := +seed=49 +scenario=feedforward
servo_feedforward_neg_ARGS := +seed=54 +scenario=feedforward_neg
servo_clip_ARGS        := +seed=50 +scenario=clip
servo_manual_ARGS      := +seed=51 +scenario=manual
servo_distrust_hold_ARGS := +seed=58 +scenario=distrust
