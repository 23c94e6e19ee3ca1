# Equalizer top-level tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built
# from dv/jeq/tb_jeq.f. Each entry runs one test class of dv/jeq/tb/bhr_jeq_tb_pkg.sv (+TEST) with
# a fixed seed (+SEED). Each test also runs with CTRL.FREEZE set (+FREEZE, the _frozen entries),
# which checks every value but the LMS updates on the same stimulus.
JEQ_TESTS += \
  jeq_smoke:tb_jeq:+TEST=smoke,+SEED=701 \
  jeq_sector_lengths:tb_jeq:+TEST=sector_lengths,+SEED=702 \
  jeq_full_length:tb_jeq:+TEST=full_length,+SEED=703 \
  jeq_gate_ends:tb_jeq:+TEST=gate_ends,+SEED=704 \
  jeq_sync_lanes:tb_jeq:+TEST=sync_lanes,+SEED=705 \
  jeq_ratio_ends:tb_jeq:+TEST=ratio_ends,+SEED=706 \
  jeq_skew:tb_jeq:+TEST=skew,+SEED=707 \
  jeq_stall_lost:tb_jeq:+TEST=stall_lost,+SEED=708 \
  jeq_stall_64_low_ratio:tb_jeq:+TEST=stall_64_low_ratio,+SEED=719 \
  jeq_slot_free_taken_last:tb_jeq:+TEST=slot_free_taken_last,+SEED=720 \
  jeq_slot_free_report_last:tb_jeq:+TEST=slot_free_report_last,+SEED=721 \
  jeq_back_to_back:tb_jeq:+TEST=back_to_back,+SEED=709 \
  jeq_latency:tb_jeq:+TEST=latency,+SEED=710 \
  jeq_apb_during:tb_jeq:+TEST=apb_during,+SEED=711 \
  jeq_freq_carry:tb_jeq:+TEST=freq_carry,+SEED=712 \
  jeq_mode_switch:tb_jeq:+TEST=mode_switch,+SEED=713 \
  jeq_asym_targets:tb_jeq:+TEST=asym_targets,+SEED=714 \
  jeq_registers:tb_jeq:+TEST=registers,+SEED=715 \
  jeq_reset_mid:tb_jeq:+TEST=reset_mid,+SEED=716 \
  jeq_random:tb_jeq:+TEST=random,+SEED=717,+SECTORS=60 \
  jeq_lms_steps:tb_jeq:+TEST=lms_steps,+SEED=718 \
  jeq_smoke_frozen:tb_jeq:+TEST=smoke,+SEED=701,+FREEZE \
  jeq_sector_lengths_frozen:tb_jeq:+TEST=sector_lengths,+SEED=702,+FREEZE \
  jeq_full_length_frozen:tb_jeq:+TEST=full_length,+SEED=703,+FREEZE \
  jeq_gate_ends_frozen:tb_jeq:+TEST=gate_ends,+SEED=704,+FREEZE \
  jeq_sync_lanes_frozen:tb_jeq:+TEST=sync_lanes,+SEED=705,+FREEZE \
  jeq_ratio_ends_frozen:tb_jeq:+TEST=ratio_ends,+SEED=706,+FREEZE \
  jeq_skew_frozen:tb_jeq:+TEST=skew,+SEED=707,+FREEZE \
  jeq_stall_lost_frozen:tb_jeq:+TEST=stall_lost,+SEED=708,+FREEZE \
  jeq_stall_64_low_ratio_frozen:tb_jeq:+TEST=stall_64_low_ratio,+SEED=719,+FREEZE \
  jeq_slot_free_taken_last_frozen:tb_jeq:+TEST=slot_free_taken_last,+SEED=720,+FREEZE \
  jeq_slot_free_report_last_frozen:tb_jeq:+TEST=slot_free_report_last,+SEED=721,+FREEZE \
  jeq_back_to_back_frozen:tb_jeq:+TEST=back_to_back,+SEED=709,+FREEZE \
  jeq_latency_frozen:tb_jeq:+TEST=latency,+SEED=710,+FREEZE \
  jeq_apb_during_frozen:tb_jeq:+TEST=apb_during,+SEED=711,+FREEZE \
  jeq_freq_carry_frozen:tb_jeq:+TEST=freq_carry,+SEED=712,+FREEZE \
  jeq_mode_switch_frozen:tb_jeq:+TEST=mode_switch,+SEED=713,+FREEZE \
  jeq_asym_targets_frozen:tb_jeq:+TEST=asym_targets,+SEED=714,+FREEZE \
  jeq_registers_frozen:tb_jeq:+TEST=registers,+SEED=715,+FREEZE \
  jeq_reset_mid_frozen:tb_jeq:+TEST=reset_mid,+SEED=716,+FREEZE \
  jeq_random_frozen:tb_jeq:+TEST=random,+SEED=717,+SECTORS=60,+FREEZE

# Readouts of each sector, closing beats in every slot, short tracking and the shortest sectors
JEQ_TESTS += \
  jeq_first_sectors:tb_jeq:+TEST=first_sectors,+SEED=722 \
  jeq_close_slots:tb_jeq:+TEST=close_slots,+SEED=723 \
  jeq_short_tracking:tb_jeq:+TEST=short_tracking,+SEED=724 \
  jeq_min_back_to_back:tb_jeq:+TEST=min_back_to_back,+SEED=725 \
  jeq_first_sectors_frozen:tb_jeq:+TEST=first_sectors,+SEED=722,+FREEZE \
  jeq_close_slots_frozen:tb_jeq:+TEST=close_slots,+SEED=723,+FREEZE \
  jeq_short_tracking_frozen:tb_jeq:+TEST=short_tracking,+SEED=724,+FREEZE \
  jeq_min_back_to_back_frozen:tb_jeq:+TEST=min_back_to_back,+SEED=725,+FREEZE

# STATUS and OVERFLOW_COUNT between the reports and the closing beats
JEQ_TESTS += \
  jeq_overflow_status:tb_jeq:+TEST=overflow_status,+SEED=726 \
  jeq_overflow_status_frozen:tb_jeq:+TEST=overflow_status,+SEED=726,+FREEZE

# Failing seeds of the regression
JEQ_TESTS += \
  jeq_asym_targets_3002:tb_jeq:+TEST=asym_targets,+SEED=3002 \
  jeq_asym_targets_3018_frozen:tb_jeq:+TEST=asym_targets,+SEED=3018,+FREEZE \
  jeq_ratio_ends_3011_frozen:tb_jeq:+TEST=ratio_ends,+SEED=3011,+FREEZE

# Target [16, 14, 5]: neither sector finds its mark, on 13 of 30 seeds with the LMS running and 2
# frozen
KNOWN_ISSUE_TESTS += jeq_asym_targets_3002 jeq_asym_targets_3018_frozen
# The proportional-only sector does not reach the advance clamp, which the rules of the timing loop
# do not make certain for every noise draw, so the test's stimulus is in question
KNOWN_ISSUE_TESTS += jeq_ratio_ends_3011_frozen
