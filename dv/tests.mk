# Top-level tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built from dv/*/tbtop.f
# Each entry runs one test class of dv/tb/bhr_tb_pkg.sv (+TEST) with a fixed seed (+SEED).
TESTS := \
  smoke:tb_top:+TEST=smoke,+SEED=1 \
  sector_lengths:tb_top:+TEST=sector_lengths,+SEED=2,+SECTORS=120 \
  stall_finding1:tb_top:+TEST=stall_finding1,+SEED=3,+STALLS=32 \
  stall_random:tb_top:+TEST=stall_random,+SEED=4,+SECTORS=40 \
  stall_out_of_order:tb_top:+TEST=stall_out_of_order,+SEED=5 \
  one_beat_between:tb_top:+TEST=one_beat_between,+SEED=6 \
  pause_after_one_beat:tb_top:+TEST=pause_after_one_beat,+SEED=7 \
  first_after_reset:tb_top:+TEST=first_after_reset,+SEED=8 \
  predecessor_independence:tb_top:+TEST=predecessor_independence,+SEED=9 \
  apriori_extremes:tb_top:+TEST=apriori_extremes,+SEED=10 \
  erasure_bursts:tb_top:+TEST=erasure_bursts,+SEED=11 \
  apb_during_sector:tb_top:+TEST=apb_during_sector,+SEED=12,+SECTORS=80 \
  bank_commands:tb_top:+TEST=bank_commands,+SEED=13 \
  bank_field_after_discard:tb_top:+TEST=bank_field_after_discard,+SEED=14 \
  bank_readback_after_reset:tb_top:+TEST=bank_readback_after_reset,+SEED=15 \
  apb_errors:tb_top:+TEST=apb_errors,+SEED=16 \
  reset_mid_traffic:tb_top:+TEST=reset_mid_traffic,+SEED=17 \
  status_queue:tb_top:+TEST=status_queue,+SEED=18 \
  init_during_sector:tb_top:+TEST=init_during_sector,+SEED=19 \
  framing_errors:tb_top:+TEST=framing_errors,+SEED=20 \
  throughput:tb_top:+TEST=throughput,+SEED=21,+SECTORS=3 \
  random_a:tb_top:+TEST=random,+SEED=22,+SECTORS=200 \
  random_b:tb_top:+TEST=random,+SEED=23,+SECTORS=200 \
  error_clear_meeting:tb_top:+TEST=error_clear_meeting,+SEED=24 \
  overlength_long:tb_top:+TEST=overlength_long,+SEED=25 \
  stall_phases:tb_top:+TEST=stall_phases,+SEED=26 \
  bank_conversion_rails:tb_top:+TEST=bank_conversion_rails,+SEED=27
