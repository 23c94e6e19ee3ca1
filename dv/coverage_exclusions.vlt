`verilator_config

// Testbenches and macro models are not design code.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// Simulation-only checkers
// These `ifndef SYNTHESIS blocks hold reference models and the signals of assertions. They
// are not built into the netlist.
coverage_off -file "*rtl/bhr_bmu.sv" -lines 115-138
coverage_off -file "*rtl/bhr_bmu_pattern.sv" -lines 206-248
coverage_off -file "*rtl/bhr_coef.sv" -lines 468-481
coverage_off -file "*rtl/bhr_coef_live.sv" -lines 73-101
coverage_off -file "*rtl/bhr_csr_counter.sv" -lines 77-83
coverage_off -file "*rtl/bhr_csr_divider.sv" -lines 99-115
coverage_off -file "*rtl/bhr_csr_quality.sv" -lines 276-304
coverage_off -file "*rtl/bhr_csr_stats.sv" -lines 286-316
coverage_off -file "*rtl/bhr_ingress.sv" -lines 141-227
coverage_off -file "*rtl/bhr_lane.sv" -lines 340-406
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 176-211
coverage_off -file "*rtl/bhr_merge.sv" -lines 338-394

// Elaboration checks
// BHR_ASSERT_INIT is an initial block that stops the run when a parameter check fails. It
// runs once at time 0 and is not logic.
coverage_off -file "*rtl/bhr_bmu.sv" -lines 183-186
coverage_off -file "*rtl/bhr_bmu_pattern.sv" -lines 251-253
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 244-247
coverage_off -file "*rtl/bhr_coef_init.sv" -lines 159-160
coverage_off -file "*rtl/bhr_csr.sv" -lines 475
coverage_off -file "*rtl/bhr_csr_adder.sv" -lines 33
coverage_off -file "*rtl/bhr_csr_counter.sv" -lines 85
coverage_off -file "*rtl/bhr_csr_divider.sv" -lines 117
coverage_off -file "*rtl/bhr_csr_quality.sv" -lines 306-307
coverage_off -file "*rtl/bhr_csr_stats.sv" -lines 271-275
coverage_off -file "*rtl/bhr_ingress_intake.sv" -lines 60
coverage_off -file "*rtl/bhr_ingress_reader.sv" -lines 37
coverage_off -file "*rtl/bhr_ingress_sched.sv" -lines 50-53
coverage_off -file "*rtl/bhr_ingress_stream.sv" -lines 55-57
coverage_off -file "*rtl/bhr_lane.sv" -lines 319
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 166-168
coverage_off -file "*rtl/bhr_lane_llr.sv" -lines 318-319
coverage_off -file "*rtl/bhr_merge.sv" -lines 334-336
coverage_off -file "*rtl/bhr_merge_fifo.sv" -lines 70

// Requests that the registers never forward
// bhr_csr sends a bank request only for fields 0 to 8 and never for a write to the active
// window (csr_decode, RequestMapped_A), and answers the others itself. The error arm of the
// access and the default arm of field_replace are defensive.
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 104
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 153

// Unused state encodings
// Each of these case statements names every state that reset and the transitions can reach.
// The default arm is defensive (all four codes in bhr_coef_init, three of four in the bank
// states of bhr_csr, seven of eight in bhr_coef_access, all five targets in the completion of
// bhr_csr).
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 170
coverage_off -file "*rtl/bhr_coef_init.sv" -lines 93
coverage_off -file "*rtl/bhr_csr.sv" -lines 183
coverage_off -file "*rtl/bhr_csr.sv" -lines 469

// Bank transfer that leaves before it completes
// In BANK_COMPLETE the transfer is in its access phase, because the request takes several
// cycles after the setup phase, so complete is high and the implicit else of this if needs a
// master that drops penable_i without pready_o, which APB4 forbids. The line holds both arms.
coverage_off -file "*rtl/bhr_csr.sv" -lines 179

// Counter saturation
// A 32-bit counter saturates after 2^32 - 1 events, more cycles than any simulation can run. The
// saturating arm of bhr_csr_counter is reached by the 8-bit instance of the register block
// testbench, but the per-pattern counters share one 32-bit adder whose carry out cannot be
// reached.
coverage_off -file "*rtl/bhr_csr_stats.sv" -lines 242

// Clamps that the field widths cannot reach
// rs = clamp(msb + 4, 0, 31) with msb from 0 to 23 for a 24-bit VAR, so rs stays in 4 to 27.
// lterm is at most (LN[127] + 15 * KLN2 + 8) >>> 4 = (708 + 10650 + 8) >>> 4 = 710 at msb 23,
// below its upper clamp of 1023. A tap rounds to at least (-2^23 + 2^11) >>> 12 = -2048, which
// is its saturation value, so the lower tap clamp is never taken either.
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 178-181
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 209-210
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 89-90

// Arms that end in return
// Release 5.052 of Verilator puts the counter of a block after its last statement, so the
// counter of an arm that ends in return is never incremented and reads 0 however often the arm
// runs. Each line below holds such an arm, and the implicit else on the same line goes with it.
// field_image serves every window read, and every field of both windows is read and compared
// at the end of every top-level test. bank_conversion_rails writes means and taps past their
// rails and fails when any of the three saturating returns wraps instead. The BACKWARD arms are
// the whole path of the two backward engines of a lane. lane_random fails when any of the
// first three returns of min4 returns another input.
coverage_off -file "*rtl/bhr_coef_access.sv" -lines 75-84
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 73-74
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 76-77
coverage_off -file "*rtl/bhr_coef_conv.sv" -lines 86-87
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 57-58
coverage_off -file "*rtl/bhr_lane_acs.sv" -lines 67-68
coverage_off -file "*rtl/bhr_lane_llr.sv" -lines 80-87
