# Equalizer top-level tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built
# from dv/jeq/tb_jeq.f. Each entry runs one test class of dv/jeq/tb/bhr_jeq_tb_pkg.sv (+TEST) with
# a fixed seed (+SEED).
JEQ_TESTS += \
  jeq_smoke:tb_jeq:+TEST=smoke,+SEED=701 \
  jeq_sector_lengths:tb_jeq:+TEST=sector_lengths,+SEED=702 \
  jeq_full_length:tb_jeq:+TEST=full_length,+SEED=703 \
  jeq_gate_ends:tb_jeq:+TEST=gate_ends,+SEED=704 \
  jeq_sync_lanes:tb_jeq:+TEST=sync_lanes,+SEED=705 \
  jeq_ratio_ends:tb_jeq:+TEST=ratio_ends,+SEED=706 \
  jeq_skew:tb_jeq:+TEST=skew,+SEED=707 \
  jeq_stall_lost:tb_jeq:+TEST=stall_lost,+SEED=708 \
  jeq_back_to_back:tb_jeq:+TEST=back_to_back,+SEED=709 \
  jeq_latency:tb_jeq:+TEST=latency,+SEED=710 \
  jeq_apb_during:tb_jeq:+TEST=apb_during,+SEED=711 \
  jeq_freq_carry:tb_jeq:+TEST=freq_carry,+SEED=712 \
  jeq_mode_switch:tb_jeq:+TEST=mode_switch,+SEED=713 \
  jeq_asym_targets:tb_jeq:+TEST=asym_targets,+SEED=714 \
  jeq_registers:tb_jeq:+TEST=registers,+SEED=715 \
  jeq_reset_mid:tb_jeq:+TEST=reset_mid,+SEED=716 \
  jeq_random:tb_jeq:+TEST=random,+SEED=717,+SECTORS=60
