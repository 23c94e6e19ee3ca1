# Equalizer unit tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built from
# dv/jeq/*/tbtop.f. A testbench of dv/jeq/unit/ may also list its tests in a fragment beside it.
JEQ_UNIT_TESTS += \
  jeq_vit_random:tb_jeq_vit:+test=random,+seed=601,+sectors=2000 \
  jeq_vit_back_to_back:tb_jeq_vit:+test=back_to_back,+seed=602,+sectors=4000 \
  jeq_vit_rails:tb_jeq_vit:+test=rails,+seed=603,+sectors=1000 \
  jeq_vit_long:tb_jeq_vit:+test=long,+seed=604,+sectors=12 \
  jeq_vit_reset:tb_jeq_vit:+test=reset,+seed=605,+sectors=1000
JEQ_UNIT_TESTS += \
  jeq_fir_lms_random:tb_jeq_fir_lms:+test=random,+seed=611,+sectors=600,+err_delay=11 \
  jeq_fir_lms_steps:tb_jeq_fir_lms:+test=steps,+seed=612,+sectors=400,+err_delay=11 \
  jeq_fir_lms_writes:tb_jeq_fir_lms:+test=writes,+seed=613,+sectors=400,+err_delay=11 \
  jeq_fir_lms_early:tb_jeq_fir_lms:+test=random,+seed=614,+sectors=300,+err_delay=1 \
  jeq_fir_lms_reset:tb_jeq_fir_lms:+test=reset,+seed=615,+sectors=400,+err_delay=11
JEQ_UNIT_TESTS += \
  jeq_timing_lock:tb_jeq_timing:+profile=lock,+seed=701,+sectors=150 \
  jeq_timing_clamp:tb_jeq_timing:+profile=clamp,+seed=702,+sectors=300 \
  jeq_timing_short:tb_jeq_timing:+profile=short,+seed=703,+sectors=1500 \
  jeq_timing_skew:tb_jeq_timing:+profile=skew,+seed=704,+sectors=300 \
  jeq_timing_carry:tb_jeq_timing:+profile=carry,+seed=705,+sectors=400 \
  jeq_timing_switch:tb_jeq_timing:+profile=switch,+seed=706,+sectors=300 \
  jeq_timing_random:tb_jeq_timing:+profile=random,+seed=707,+sectors=1000 \
  jeq_timing_fast:tb_jeq_timing:+profile=random,+seed=708,+sectors=400,+fir_delay=5,+vit_delay=9 \
  jeq_timing_reset:tb_jeq_timing:+profile=reset,+seed=709,+sectors=500

include $(sort $(wildcard dv/jeq/unit/*.mk))
