# Register block and configuration slot tests
JEQ_UNIT_TESTS += \
  jeq_csr_random:tb_jeq_csr:+test=random,+seed=701 \
  jeq_csr_reset:tb_jeq_csr:+test=reset,+seed=702 \
  jeq_csr_long:tb_jeq_csr:+test=random,+seed=703
