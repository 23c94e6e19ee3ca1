# Unit tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built from dv/*/tbtop.f
UNIT_TESTS := \
  bmu_random:tb_bmu:+test=random,+seed=101,+cycles=400000 \
  bmu_corners:tb_bmu:+test=corners,+seed=102 \
  bmu_parity:tb_bmu:+test=parity,+seed=103,+cycles=200000 \
  lane_random:tb_lane:+profile=random,+lane=0,+seed=201 \
  lane_random_odd:tb_lane:+profile=random,+lane=1,+seed=202 \
  lane_back_to_back:tb_lane:+profile=back_to_back,+lane=0,+seed=203 \
  lane_corners:tb_lane:+profile=corners,+lane=1,+seed=204 \
  lane_reset:tb_lane:+profile=reset,+lane=0,+seed=205
UNIT_TESTS += \
  rls_random:tb_rls:+profile=random,+seed=301,+cycles=100000 \
  rls_runs:tb_rls:+profile=runs,+seed=302,+cycles=60000 \
  rls_reset:tb_rls:+profile=reset,+seed=303,+cycles=100000
UNIT_TESTS += \
  rls_math_random:tb_rls_math:+test=random,+seed=501,+updates=200000 \
  rls_math_corners:tb_rls_math:+test=corners,+seed=502 \
  rls_math_stream:tb_rls_math:+test=stream,+seed=503,+updates=200000
UNIT_TESTS += \
  csr_map:tb_csr:+test=map,+seed=401 \
  csr_counters:tb_csr:+test=counters,+seed=402,+cycles=4000 \
  csr_quality:tb_csr:+test=quality,+seed=403,+cycles=20000
