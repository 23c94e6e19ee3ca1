# Equalizer unit tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built from
# dv/jeq/*/tbtop.f. A testbench of dv/jeq/unit/ may also list its tests in a fragment beside it.
JEQ_UNIT_TESTS += \
  jeq_vit_random:tb_jeq_vit:+test=random,+seed=601,+sectors=400 \
  jeq_vit_back_to_back:tb_jeq_vit:+test=back_to_back,+seed=602,+sectors=1000 \
  jeq_vit_rails:tb_jeq_vit:+test=rails,+seed=603,+sectors=300 \
  jeq_vit_long:tb_jeq_vit:+test=long,+seed=604,+sectors=8 \
  jeq_vit_reset:tb_jeq_vit:+test=reset,+seed=605,+sectors=400

include $(sort $(wildcard dv/jeq/unit/*.mk))
