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

# Adaptation, status and statistics tests
TESTS += \
  adapt_training_basic:tb_top:+TEST=adapt_training_basic,+SEED=41 \
  hazard_single_pattern:tb_top:+TEST=hazard_single_pattern,+SEED=42 \
  fail_after_next_started:tb_top:+TEST=fail_after_next_started,+SEED=43 \
  two_tags_both_orders:tb_top:+TEST=two_tags_both_orders,+SEED=44 \
  second_pass_same_tag:tb_top:+TEST=second_pass_same_tag,+SEED=45 \
  apb_bank_during_adaptation:tb_top:+TEST=apb_bank_during_adaptation,+SEED=46 \
  init_with_updates_in_flight:tb_top:+TEST=init_with_updates_in_flight,+SEED=47 \
  divergence_clean_and_dirty:tb_top:+TEST=divergence_clean_and_dirty,+SEED=48 \
  fail_then_field_write:tb_top:+TEST=fail_then_field_write,+SEED=49 \
  margin_63:tb_top:+TEST=margin_63,+SEED=50 \
  decoder_latency_statuses:tb_top:+TEST=decoder_latency_statuses,+SEED=51,+SECTORS=12 \
  reset_mid_adaptation:tb_top:+TEST=reset_mid_adaptation,+SEED=52 \
  erasure_burst_bank:tb_top:+TEST=erasure_burst_bank,+SEED=53 \
  stats_random:tb_top:+TEST=stats_random,+SEED=54,+SECTORS=6 \
  status_queue_full:tb_top:+TEST=status_queue_full,+SEED=55

# Cover point tests
TESTS += \
  buffers_ahead:tb_top:+TEST=buffers_ahead,+SEED=81 \
  quality_writes:tb_top:+TEST=quality_writes,+SEED=82 \
  clear_meeting_sides:tb_top:+TEST=clear_meeting_sides,+SEED=83

# Tests added by the mutation probe
TESTS += \
  reset_pass_reads:tb_top:+TEST=reset_pass_reads,+SEED=61 \
  init_partial_discard:tb_top:+TEST=init_partial_discard,+SEED=62 \
  snapshot_reuse:tb_top:+TEST=snapshot_reuse,+SEED=63

# All-features regression
TESTS += \
  regress_a:tb_top:+TEST=regress,+SEED=71 \
  regress_b:tb_top:+TEST=regress,+SEED=72,+RESETS=1 \
  regress_c:tb_top:+TEST=regress,+SEED=73

# Tests that fail on a known fault of the design. make test runs and reports them, but their
# outcome does not count in its totals.
KNOWN_ISSUE_TESTS :=
