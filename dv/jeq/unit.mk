# Equalizer unit tests: one entry name:tbtop:plusargs each (plusargs comma-separated)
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
