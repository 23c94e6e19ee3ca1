[tasks]
forward_compare invariant
forward_engine engine
forward_plain_engine engine
forward_span1 invariant
forward_span2 invariant
forward_span3_0_full invariant
forward_span3_1_full invariant
forward_span4_0_full invariant
forward_span4_1_full invariant
forward_span4_2_full invariant
forward_span4_3_full invariant
forward_relative invariant
forward_cover cover
backward_compare invariant
backward_engine engine
backward_plain_engine engine
backward_span1 invariant
backward_span2 invariant
backward_span3_0_full invariant
backward_span3_1_full invariant
backward_span4_0_full invariant
backward_span4_1_full invariant
backward_span4_2_full invariant
backward_span4_3_full invariant
backward_relative invariant
backward_cover cover

[options]
invariant: mode prove
invariant: depth 1
engine: mode prove
engine: depth 2
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
forward_compare: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=2 -G EngineProof=0 -G SpreadProof=0 -G RelativeProof=0
forward_engine: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=2 -G SpreadProof=0 -G RelativeProof=0
forward_plain_engine: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G CHAINED=0 -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=2 -G SpreadProof=0 -G RelativeProof=0
forward_span1: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=1
forward_span2: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=2
forward_span3_0_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=3 -G PairSlices=2 -G PairSlice=0
forward_span3_1_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=3 -G PairSlices=2 -G PairSlice=1
forward_span4_0_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=0
forward_span4_1_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=1
forward_span4_2_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=2
forward_span4_3_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=3
forward_relative: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=0 -G EngineProof=1 -G SpreadProof=1 -G RelativeProof=2
forward_cover: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=0 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=0 -G EngineProof=0 -G SpreadProof=0 -G RelativeProof=0
backward_compare: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=2 -G EngineProof=0 -G SpreadProof=0 -G RelativeProof=0
backward_engine: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=2 -G SpreadProof=0 -G RelativeProof=0
backward_plain_engine: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G CHAINED=0 -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=2 -G SpreadProof=0 -G RelativeProof=0
backward_span1: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=1
backward_span2: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=2
backward_span3_0_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=3 -G PairSlices=2 -G PairSlice=0
backward_span3_1_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=3 -G PairSlices=2 -G PairSlice=1
backward_span4_0_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=0
backward_span4_1_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=1
backward_span4_2_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=2
backward_span4_3_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=1 -G EngineProof=0 -G SpreadProof=2 -G RelativeProof=0 -G PairSpan=4 -G PairSlices=4 -G PairSlice=3
backward_relative: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=0 -G EngineProof=1 -G SpreadProof=1 -G RelativeProof=2
backward_cover: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_lane_acs.sv bhr_lane_acs_check.sv --top bhr_lane_acs_check -G BACKWARD=1 -G MetricWidth=6 -G CostCap=4 -G LogMax=1 -G ApriCap=2 -G CompareProof=0 -G EngineProof=0 -G SpreadProof=0 -G RelativeProof=0
prep -top bhr_lane_acs_check

[files]
../rtl/bhr_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_lane_acs.sv
bhr_lane_acs_check.sv
