`verilator_config

// Every range of design lines ends in a comment that gives the number and a fragment of its
// first line, and of its last line for a range, in the form  // 120 "text" 134 "text". make
// coverage checks each fragment against its line and stops on a fragment that has moved, so
// after an edit of the RTL you move the range and keep the fragment.

// Testbenches and macro models are not design code.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// Simulation-only checkers
// These `ifndef SYNTHESIS blocks hold reference models and the signals of assertions. They
// are not built into the netlist.
coverage_off -file "*rtl/bhr_bmu.sv" -lines 146-169 // 146 "`ifndef SYNTHESIS" 169 "`endif"
coverage_off -file "*rtl/bhr_bmu_pattern.sv" -lines 326-389 // 326 "`ifndef SYNTHESIS" 389 "`endif"
coverage_off -file "*rtl/bhr_coef.sv" -lines 468-481 // 468 "`ifndef SYNTHESIS" 481 "`endif"
coverage_off -file "*rtl/bhr_coef_live.sv" -lines 73-101 // 73 "`ifndef SYNTHESIS" 101 "`endif"
coverage_off -file "*rtl/bhr_csr_counter.sv" -lines 79-107 // 79 "`ifndef SYNTHESIS" 107 "`endif"
coverage_off -file "*rtl/bhr_csr_divider.sv" -lines 99-115 // 99 "`ifndef SYNTHESIS" 115 "`endif"
coverage_off -file "*rtl/bhr_csr_quality.sv" -lines 276-371 // 276 "`ifndef SYNTHESIS" 371 "`endif"
coverage_off -file "*rtl/bhr_csr_stats.sv" -lines 286-316 // 286 "`ifndef SYNTHESIS" 316 "`endif"
coverage_off -file "*rtl/bhr_ingress.sv" -lines 141-227 // 141 "`ifndef SYNTHESIS" 227 "`endif"
coverage_off -file "*rtl/bhr_lane.sv" -lines 165-178 // 165 "`ifndef SYNTHESIS" 178 "`endif"
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 176-211 // 176 "`ifndef SYNTHESIS" 211 "`endif"
coverage_off -file "*rtl/bhr_lane_ctrl.sv" -lines 361-414 // 361 "`ifndef SYNTHESIS" 414 "`endif"
coverage_off -file "*rtl/bhr_merge.sv" -lines 356-465 // 356 "`ifndef SYNTHESIS" 465 "`endif"

// Elaboration checks
// BHR_ASSERT_INIT is an initial block that stops the run when a parameter check fails. It
// runs once at time 0 and is not logic.
coverage_off -file "*rtl/bhr_bmu.sv" -lines 213-217 // 213 "`BHR_ASSERT_INIT(a_latency, GammaStage =" 217 "`BHR_ASSERT_INIT(a_gamma_width, COST_CAP"
coverage_off -file "*rtl/bhr_bmu_pattern.sv" -lines 392-402 // 392 "`BHR_ASSERT_INIT(a_cost_width, COST_CAP" 402 "`BHR_ASSERT_INIT(a_digits, NOISE_W % 2 ="
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 244-247 // 244 "`BHR_ASSERT_INIT(TableCostUnit_A, CONV_D" 247 "`BHR_ASSERT_INIT(TableLogWidth_A, CONV_L"
coverage_off -file "*rtl/bhr_coef_init.sv" -lines 159-160 // 159 "`BHR_ASSERT_INIT(MeanFits_A, SumW + RLS_" 160 "`BHR_ASSERT_INIT(DrainFits_A, INIT_DRAIN"
coverage_off -file "*rtl/bhr_csr.sv" -lines 488 // 488 "`BHR_ASSERT_INIT(SkipCountsFollow_A,"
coverage_off -file "*rtl/bhr_csr_adder.sv" -lines 33 // 33 "`BHR_ASSERT_INIT(Split_A, LOW_W > 0 && L"
coverage_off -file "*rtl/bhr_csr_counter.sv" -lines 109 // 109 "`BHR_ASSERT_INIT(StepFits_A, STEP_W < WI"
coverage_off -file "*rtl/bhr_csr_divider.sv" -lines 117 // 117 "`BHR_ASSERT_INIT(HeadFits_A, HeadWidth <"
coverage_off -file "*rtl/bhr_csr_quality.sv" -lines 373-374 // 373 "`BHR_ASSERT_INIT(DelayFits_A, QUALITY_LA" 374 "`BHR_ASSERT_INIT(WidthsFit_A,"
coverage_off -file "*rtl/bhr_csr_stats.sv" -lines 271-275 // 271 "`BHR_ASSERT_INIT(InEventTiming_A, InEven" 275 "`BHR_ASSERT_INIT(TransferTiming_A, Trans"
coverage_off -file "*rtl/bhr_ingress_intake.sv" -lines 60 // 60 "`BHR_ASSERT_INIT(FreeAheadSpan_A, FreeAh"
coverage_off -file "*rtl/bhr_ingress_reader.sv" -lines 37 // 37 "`BHR_ASSERT_INIT(SeedBeforeUse_A, Advanc"
coverage_off -file "*rtl/bhr_ingress_sched.sv" -lines 50-53 // 50 "`BHR_ASSERT_INIT(TwoSlotsInFlight_A, SLO" 53 "`BHR_ASSERT_INIT(FreeLimitReset_A, FreeL"
coverage_off -file "*rtl/bhr_ingress_sched.sv" -lines 350 // 350 "`BHR_ASSERT_INIT(CreditLatency_A, CREDIT"
coverage_off -file "*rtl/bhr_ingress_stream.sv" -lines 55-57 // 55 "`BHR_ASSERT_INIT(FetchAfterSlotStart_A," 57 "`BHR_ASSERT_INIT(FetchFitsSlot_A, FetchL"
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 163-165 // 163 "`BHR_ASSERT_INIT(SpreadFits_A, 4 * (Chan" 165 "`BHR_ASSERT_INIT(GammaFits_A, ChannelMa"
coverage_off -file "*rtl/bhr_lane_ctrl.sv" -lines 339-341 // 339 "`BHR_ASSERT_INIT(LeadFits_A, REC_LAT >=" 341 "`BHR_ASSERT_INIT(ChainLag_A, CHAIN_LAG ="
coverage_off -file "*rtl/bhr_lane_llr.sv" -lines 338-342 // 338 "`BHR_ASSERT_INIT(SoDigits_A, Digits == 4" 342 "`BHR_ASSERT_INIT(MagLimit_A, ((APPMAG_MA"
coverage_off -file "*rtl/bhr_merge.sv" -lines 343-354 // 343 "`BHR_ASSERT_INIT(OutDataWidth_A, $bits(b" 354 "`BHR_ASSERT_INIT(CreditSlack_A, CreditSl"
coverage_off -file "*rtl/bhr_merge_fifo.sv" -lines 70 // 70 "`BHR_ASSERT_INIT(DepthPositive_A, DEPTH"

// Requests that the registers never forward
// bhr_csr sends a bank request only for fields 0 to 8 and never for a write to the active
// window (csr_decode, RequestMapped_A), and answers the others itself. The error arm of the
// access and the default arm of field_replace are defensive.
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 104 // 104 "default: ;"
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 153 // 153 "state_d = request_err ? AccRespond : Acc"

// Unused state encodings
// Each of these case statements names every state that reset and the transitions can reach.
// The default arm is defensive (all four codes in bhr_coef_init, three of four in the bank
// states of bhr_csr, seven of eight in bhr_coef_access, all five targets in the completion of
// bhr_csr).
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 170 // 170 "default: state_d = AccIdle;"
coverage_off -file "*rtl/bhr_coef_init.sv" -lines 93 // 93 "default:  state_d = PassIdle;"
coverage_off -file "*rtl/bhr_csr.sv" -lines 196 // 196 "default: bank_state_d = BANK_IDLE;"
coverage_off -file "*rtl/bhr_csr.sv" -lines 482 // 482 "default:    ;"

// Bank transfer that leaves before it completes
// In BANK_COMPLETE the transfer is in its access phase, because the request takes several
// cycles after the setup phase, so complete is high and the implicit else of this if needs a
// master that drops penable_i without pready_o, which APB4 forbids. The line holds both arms.
coverage_off -file "*rtl/bhr_csr.sv" -lines 192 // 192 "if (complete || !psel_i) begin"

// Counter saturation
// A 32-bit counter saturates after 2^32 - 1 events, more cycles than any simulation can run. The
// saturating arm of bhr_csr_counter is reached by the 8-bit instance of the register block
// testbench, but the per-pattern counters share one 32-bit adder whose carry out cannot be
// reached.
coverage_off -file "*rtl/bhr_csr_stats.sv" -lines 242 // 242 "assign pattern_next = pattern_carry ? '1"

// Clamps that the field widths cannot reach
// rs = clamp(msb + 4, 0, 31) with msb from 0 to 23 for a 24-bit VAR, so rs stays in 4 to 27.
// lterm is at most (LN[127] + 15 * KLN2 + 8) >>> 4 = (708 + 10650 + 8) >>> 4 = 710 at msb 23,
// below its upper clamp of 1023. A tap rounds to at least (-2^23 + 2^11) >>> 12 = -2048, which
// is its saturation value, so the lower tap clamp is never taken either.
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 178-181 // 178 "if (shift_sum < 0) begin" 181 "rs_d = RsHigh[RS_W-1:0];"
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 209-210 // 209 "end else if (log_scaled > LtermHigh) beg" 210 "lterm_d = LtermHigh[LOG_W-1:0];"
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 89-90 // 89 "if (scaled < TapLow) begin" 90 "return TapLow[TAP_W-1:0];"

// Arms that end in return
// Release 5.052 of Verilator puts the counter of a block after its last statement, so the
// counter of an arm that ends in return is never incremented and reads 0 however often the arm
// runs. Each line below holds such an arm, and the implicit else on the same line goes with it.
// field_image serves every window read, and every field of both windows is read and compared
// at the end of every top-level test. bank_conversion_rails writes means and taps past their
// rails and fails when any of the three saturating returns wraps instead. The BACKWARD arms are
// the whole path of the two backward engines of a lane. lane_random fails when any of the
// first three returns of min4 returns another input.
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 75-84 // 75 "FLD_T1:  return APB_DATA_W'(entry.t1);" 84 "default: return '0;"
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 73-74 // 73 "if (scaled > MeanHigh) begin" 74 "return MeanHigh[MEAN_W-1:0];"
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 76-77 // 76 "if (scaled < MeanLow) begin" 77 "return MeanLow[MEAN_W-1:0];"
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 86-87 // 86 "if (scaled > TapHigh) begin" 87 "return TapHigh[TAP_W-1:0];"
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 59-60 // 59 "if (BACKWARD) begin" 60 "return PAT_W'((state << 1) | bit_value);"
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 69-70 // 69 "if (BACKWARD) begin" 70 "return pattern[STATE_W-1:0];"
coverage_off -file "*rtl/bhr_lane_llr.sv" -lines 83-90 // 83 "if (a_b && a_c && a_d) begin" 90 "return c;"
