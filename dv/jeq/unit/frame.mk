# Framing unit tests
JEQ_UNIT_TESTS += \
  jeq_frame_random:tb_jeq_frame:+test=random,+seed=601,+sectors=300 \
  jeq_frame_nostall:tb_jeq_frame:+test=nostall,+seed=602,+sectors=300 \
  jeq_frame_overflow:tb_jeq_frame:+test=overflow,+seed=603,+sectors=60 \
  jeq_frame_slots:tb_jeq_frame:+test=slots,+seed=604,+sectors=400 \
  jeq_frame_sse:tb_jeq_frame:+test=sse,+seed=605,+sectors=12
