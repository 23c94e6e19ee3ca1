// RLS update arithmetic

`include "bhr_assert.svh"

module bhr_rls_math
  import bhr_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                          valid_i,
    input bhr_rls_state_t                                state_i,
    input logic signed    [           2:0][SAMPLE_W-1:0] samples_i,
    input logic           [FORGET_K_W-1:0]               forget_k_i,
    // verilator lint_off UNUSEDSIGNAL // the selection controls belong to the issue logic
    input bhr_rls_cfg_t                                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [    SIDE_W-1:0]               side_i,

    output logic                        valid_o,
    output bhr_rls_state_t              state_o,
    output logic                        diverge_o,
    output logic           [SIDE_W-1:0] side_o
);

  localparam int unsigned Latency = ADAPT_WB_LAT - 1;

  // Stages, counted in registers after the inputs
  localparam int unsigned InStage = 1;
  localparam int unsigned NoiseStage = 2;
  localparam int unsigned RegressorStage = 3;
  localparam int unsigned MeanSumStage = 4;
  localparam int unsigned MeanStage = 5;
  localparam int unsigned ErrorStage = 6;
  localparam int unsigned VarSumStage = 9;
  localparam int unsigned VarCheckStage = 11;
  localparam int unsigned GainStage = 17;
  localparam int unsigned TapSumStage = 20;
  localparam int unsigned TapCheckStage = 21;
  localparam int unsigned PCheckStage = 24;
  localparam int unsigned OutStage = 25;

  // Binary points
  localparam int unsigned XShift = RLS_NOISE_SHIFT;
  localparam int unsigned PredShift = RLS_TAP_FRAC;
  localparam int unsigned TapShift = RLS_GAIN_FRAC + RLS_X_FRAC - RLS_TAP_FRAC;

  // Widths that hold every value the inputs can produce
  localparam int unsigned NoiseW = RLS_MEAN_W + 1;
  localparam int unsigned XW = NoiseW - XShift;
  localparam int unsigned ErrW = 17;
  localparam int unsigned ErrTreeW = ErrW + PredShift;
  localparam int unsigned TapTreeW = RLS_P_W + ErrW - 1;
  localparam int unsigned VarTreeW = VAR_W + FORGET_K_MAX + 2;
  localparam int unsigned VarRawW = VarTreeW - FORGET_K_MIN;
  localparam int unsigned MeanTreeW = RLS_MEAN_W + FORGET_K_MAX + 1;
  localparam int unsigned MeanRawW = MeanTreeW - FORGET_K_MIN;
  localparam int unsigned HalfVar = VAR_W / 2;

  // Rows of the multiplier trees
  localparam int unsigned ErrRows = 2 * (XW + 1) + 2;
  localparam int unsigned VarRows = ErrW + 1 + 3;
  localparam int unsigned TapRows = ErrW + 1 + 2;

  localparam logic signed [NoiseW-1:0] XRound = NoiseW'(2 ** (XShift - 1));
  localparam logic [ErrTreeW-1:0] ErrRound = ErrTreeW'(2 ** (PredShift - 1) - 1);
  localparam logic [TapTreeW-1:0] TapRound = TapTreeW'(2 ** (TapShift - 1));
  localparam longint TapTop = 64'sd1 << RLS_TAP_FRAC;
  localparam longint VarTop = 64'sd1 << VAR_W;

  // Fields and controls that ride to the write-back
  typedef struct packed {
    logic signed [RLS_TAP_W-1:0] t2;
    logic signed [RLS_TAP_W-1:0] t1;
    logic signed [RLS_MEAN_W-1:0] m2;
    logic signed [RLS_MEAN_W-1:0] m1;
    logic signed [RLS_MEAN_W-1:0] m0;
    logic [VAR_W-1:0] s2;
    logic [FORGET_K_W-1:0] k;
    logic [RLS_P_W-1:0] delta;
    logic [SIDE_W-1:0] side;
  } ride_t;

  // Checks on the variance bounds
  typedef struct packed {
    logic above;
    logic floor_high_less;
    logic floor_high_equal;
    logic floor_low_less;
    logic ceil_high_greater;
    logic ceil_high_equal;
    logic ceil_low_greater;
  } var_check_t;

  logic [Latency-1:0] valid_q;

  // Input registers
  bhr_rls_state_t source_q;
  logic signed [2:0][SAMPLE_W-1:0] samples_q;
  logic [FORGET_K_W-1:0] k_q;
  logic [RLS_P_W-1:0] p_limit_q;
  logic [VAR_W-1:0] var_floor_q;
  logic [VAR_W-1:0] var_ceil_q;
  logic [RLS_P_W-1:0] delta_q;
  logic [SIDE_W-1:0] side_q;

  // Fields and controls along the pipeline
  ride_t ride_in;
  ride_t ride_noise;
  ride_t ride_regressor;
  ride_t ride_error;
  ride_t ride_gain;
  // verilator lint_off UNUSEDSIGNAL // K is not used after the gain, and synthesis drops its bits
  ride_t ride_out;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0][RLS_P_W-1:0] p_regressor;
  logic [2:0][RLS_P_W-1:0] p_gain;
  logic [FORGET_K_W-1:0] k_mean;
  logic [FORGET_K_W-1:0] k_var;
  logic [2*VAR_W-1:0] var_bounds;
  logic [RLS_P_W-1:0] p_limit_gain;

  // Noise and regressor
  logic signed [2:0][NoiseW-1:0] noise_d;
  logic signed [2:0][NoiseW-1:0] noise_q;
  logic signed [2:0][XW-1:0] x_d;
  logic signed [2:0][XW-1:0] x_q;
  logic signed [2:1][XW-1:0] x_negated_d;
  logic signed [2:1][XW-1:0] x_negated_q;

  // Means
  logic [2:0][MeanTreeW-1:0] mean_shifted_q;
  logic [MeanTreeW-1:0] mean_round_q;
  logic [2:0][MeanTreeW-1:0] mean_sum;
  logic [2:0][MeanTreeW-1:0] mean_carry;
  logic [2:0][MeanTreeW-1:FORGET_K_MIN] mean_total;
  logic signed [2:0][RLS_MEAN_W-1:0] mean_d;
  logic signed [2:0][RLS_MEAN_W-1:0] mean_q;
  logic signed [2:0][RLS_MEAN_W-1:0] mean_out;

  // Prediction error
  logic [ErrRows-1:0][ErrTreeW-1:0] err_rows;
  logic [ErrTreeW-1:0] err_sum_d;
  logic [ErrTreeW-1:0] err_carry_d;
  logic [ErrTreeW-1:0] err_sum_q;
  logic [ErrTreeW-1:0] err_carry_q;
  logic signed [ErrW-1:0] err;
  logic signed [ErrW-1:0] err_gain;

  // Variance
  logic [VarRows-1:0][VarTreeW-1:0] var_rows;
  logic [VarTreeW-1:0] var_sum_d;
  logic [VarTreeW-1:0] var_carry_d;
  logic [VarTreeW-1:0] var_sum_q;
  logic [VarTreeW-1:0] var_carry_q;
  logic [VarTreeW-1:FORGET_K_MIN] var_total;
  logic [VarRawW-1:0] var_shifted;
  var_check_t var_check_q;
  logic [VAR_W-1:0] var_value_q;
  logic var_low_q;
  logic var_high_q;
  logic [VAR_W-1:0] var_value_check;
  logic [VAR_W-1:0] var_out;
  logic var_bad_out;

  // Gain
  logic signed [1:0][RLS_P_W-1:0] pi_gain;
  logic signed [1:0][RLS_P_W-1:0] gain;
  logic quad_negative_gain;
  logic quad_negative_out;

  // Taps
  logic [1:0][TapRows-1:0][TapTreeW-1:0] tap_rows;
  logic [1:0][TapTreeW-1:0] tap_sum_d;
  logic [1:0][TapTreeW-1:0] tap_carry_d;
  logic [1:0][TapTreeW-1:0] tap_sum_q;
  logic [1:0][TapTreeW-1:0] tap_carry_q;
  logic [1:0][TapTreeW-1:TapShift] tap_raw;
  logic [1:0] tap_bad_d;
  logic [1:0] tap_bad_q;
  logic signed [1:0][RLS_TAP_W-1:0] tap_q;
  logic [1:0] tap_bad_out;
  logic signed [1:0][RLS_TAP_W-1:0] tap_out;

  // P
  logic [2:0][RLS_P_W-1:0] p_next;
  logic p_bad;

  // Write-back
  logic diverge_d;
  bhr_rls_state_t state_d;
  bhr_rls_state_t state_out_q;
  logic diverge_out_q;
  logic [SIDE_W-1:0] side_out_q;

  // Move valid along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // Register the inputs before any logic
  always_ff @(posedge clk_i) begin
    source_q    <= state_i;
    samples_q   <= samples_i;
    k_q         <= forget_k_i;
    p_limit_q   <= cfg_i.p_limit;
    var_floor_q <= cfg_i.var_floor;
    var_ceil_q  <= cfg_i.var_ceil;
    delta_q     <= cfg_i.delta;
    side_q      <= side_i;
  end

  // Carry the source fields and controls to the stages that use them
  assign ride_in.t1 = source_q.t1;
  assign ride_in.t2 = source_q.t2;
  assign ride_in.m0 = source_q.m0;
  assign ride_in.m1 = source_q.m1;
  assign ride_in.m2 = source_q.m2;
  assign ride_in.s2 = source_q.s2;
  assign ride_in.k = k_q;
  assign ride_in.delta = delta_q;
  assign ride_in.side = side_q;

  bhr_rls_delay #(
      .WIDTH($bits(ride_t)),
      .DEPTH(NoiseStage - InStage)
  ) u_ride_noise (
      .clk_i (clk_i),
      .data_i(ride_in),
      .data_o(ride_noise)
  );

  bhr_rls_delay #(
      .WIDTH($bits(ride_t)),
      .DEPTH(RegressorStage - NoiseStage)
  ) u_ride_regressor (
      .clk_i (clk_i),
      .data_i(ride_noise),
      .data_o(ride_regressor)
  );

  bhr_rls_delay #(
      .WIDTH($bits(ride_t)),
      .DEPTH(ErrorStage - RegressorStage)
  ) u_ride_error (
      .clk_i (clk_i),
      .data_i(ride_regressor),
      .data_o(ride_error)
  );

  bhr_rls_delay #(
      .WIDTH($bits(ride_t)),
      .DEPTH(GainStage - ErrorStage)
  ) u_ride_gain (
      .clk_i (clk_i),
      .data_i(ride_error),
      .data_o(ride_gain)
  );

  bhr_rls_delay #(
      .WIDTH($bits(ride_t)),
      .DEPTH(OutStage - 1 - GainStage)
  ) u_ride_out (
      .clk_i (clk_i),
      .data_i(ride_gain),
      .data_o(ride_out)
  );

  bhr_rls_delay #(
      .WIDTH(3 * RLS_P_W),
      .DEPTH(RegressorStage - InStage)
  ) u_p_regressor (
      .clk_i (clk_i),
      .data_i({source_q.p22, source_q.p12, source_q.p11}),
      .data_o(p_regressor)
  );

  bhr_rls_delay #(
      .WIDTH(3 * RLS_P_W),
      .DEPTH(GainStage - RegressorStage)
  ) u_p_gain (
      .clk_i (clk_i),
      .data_i(p_regressor),
      .data_o(p_gain)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(MeanSumStage - RegressorStage)
  ) u_k_mean (
      .clk_i (clk_i),
      .data_i(ride_regressor.k),
      .data_o(k_mean)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(VarSumStage - ErrorStage)
  ) u_k_var (
      .clk_i (clk_i),
      .data_i(ride_error.k),
      .data_o(k_var)
  );

  bhr_rls_delay #(
      .WIDTH(2 * VAR_W),
      .DEPTH(VarSumStage - InStage)
  ) u_var_bounds (
      .clk_i (clk_i),
      .data_i({var_ceil_q, var_floor_q}),
      .data_o(var_bounds)
  );

  bhr_rls_delay #(
      .WIDTH(RLS_P_W),
      .DEPTH(GainStage - InStage)
  ) u_p_limit (
      .clk_i (clk_i),
      .data_i(p_limit_q),
      .data_o(p_limit_gain)
  );

  // Form the noise samples N_j = y_j 2^14 - M_j
  always_comb begin
    noise_d[0] = NoiseW'($signed({samples_q[0], {RLS_MEAN_FRAC{1'b0}}})) - NoiseW'(source_q.m0);
    noise_d[1] = NoiseW'($signed({samples_q[1], {RLS_MEAN_FRAC{1'b0}}})) - NoiseW'(source_q.m1);
    noise_d[2] = NoiseW'($signed({samples_q[2], {RLS_MEAN_FRAC{1'b0}}})) - NoiseW'(source_q.m2);
  end

  always_ff @(posedge clk_i) begin
    noise_q <= noise_d;
  end

  // Round the regressor, and its negation for the prediction
  // -x = (~N + 2^9) >>> 10 has a carry chain of the same length as x, so it costs no stage.
  always_comb begin
    for (int unsigned index = 0; index < 3; index++) begin
      x_d[index] = XW'(($signed(noise_q[index]) + XRound) >>> XShift);
    end
    for (int unsigned index = 1; index < 3; index++) begin
      x_negated_d[index] = XW'((~$signed(noise_q[index]) + XRound) >>> XShift);
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= x_d;
    x_negated_q <= x_negated_d;
  end

  // Update the means: M' = sat24((M 2^K + N + 2^(K-1)) >>> K)
  // M' lies between M and y 2^14, which both fit 24 bits, so the saturation never acts and is
  // left out. MeanFits_A checks this.
  for (genvar index = 0; index < 3; index++) begin : g_mean
    logic [2:0][MeanTreeW-1:0] rows;
    logic signed [MeanRawW-1:0] shifted;

    assign rows[0] = mean_shifted_q[index];
    assign rows[1] = MeanTreeW'($signed(noise_q[index]));
    assign rows[2] = mean_round_q;

    bhr_rls_csa #(
        .ROWS (3),
        .WIDTH(MeanTreeW)
    ) u_tree (
        .rows_i (rows),
        .sum_o  (mean_sum[index]),
        .carry_o(mean_carry[index])
    );

    bhr_rls_add #(
        .WIDTH   (MeanTreeW),
        .SEGMENTS(MeanSumStage - NoiseStage),
        .DROP    (FORGET_K_MIN)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (mean_sum[index]),
        .b_i  (mean_carry[index]),
        .sum_o(mean_total[index])
    );

    assign shifted = $signed(mean_total[index]) >>> (k_mean - FORGET_K_W'(FORGET_K_MIN));
    assign mean_d[index] = shifted[RLS_MEAN_W-1:0];

    `BHR_ASSERT(MeanFits_A,
                valid_q[MeanSumStage-1] |->
                &shifted[MeanRawW-1:RLS_MEAN_W-1] || !(|shifted[MeanRawW-1:RLS_MEAN_W-1]))
  end

  always_ff @(posedge clk_i) begin
    mean_q <= mean_d;
  end

  bhr_rls_delay #(
      .WIDTH(3 * RLS_MEAN_W),
      .DEPTH(OutStage - 1 - MeanStage)
  ) u_mean_out (
      .clk_i (clk_i),
      .data_i(mean_q),
      .data_o(mean_out)
  );

  // Prediction error: e = (x0 2^22 + T1 (-x1) + T2 (-x2) + 2^21 - 1) >>> 22
  bhr_rls_pp #(
      .A_W     (RLS_TAP_W),
      .A_SIGNED(1'b1),
      .B_W     (XW),
      .B_SIGNED(1'b1),
      .WIDTH   (ErrTreeW)
  ) u_err_pp1 (
      .a_i   (ride_regressor.t1),
      .b_i   (x_negated_q[1]),
      .rows_o(err_rows[ErrRows-1-:XW+1])
  );

  bhr_rls_pp #(
      .A_W     (RLS_TAP_W),
      .A_SIGNED(1'b1),
      .B_W     (XW),
      .B_SIGNED(1'b1),
      .WIDTH   (ErrTreeW)
  ) u_err_pp2 (
      .a_i   (ride_regressor.t2),
      .b_i   (x_negated_q[2]),
      .rows_o(err_rows[ErrRows-1-(XW+1)-:XW+1])
  );

  assign err_rows[1] = ErrTreeW'($signed(x_q[0])) << PredShift;
  assign err_rows[0] = ErrRound;

  bhr_rls_csa #(
      .ROWS (ErrRows),
      .WIDTH(ErrTreeW)
  ) u_err_tree (
      .rows_i (err_rows),
      .sum_o  (err_sum_d),
      .carry_o(err_carry_d)
  );

  always_ff @(posedge clk_i) begin
    err_sum_q   <= err_sum_d;
    err_carry_q <= err_carry_d;
  end

  bhr_rls_add #(
      .WIDTH   (ErrTreeW),
      .SEGMENTS(ErrorStage - RegressorStage - 1),
      .DROP    (PredShift)
  ) u_err_add (
      .clk_i(clk_i),
      .a_i  (err_sum_q),
      .b_i  (err_carry_q),
      .sum_o(err)
  );

  bhr_rls_delay #(
      .WIDTH(ErrW),
      .DEPTH(GainStage - ErrorStage)
  ) u_err_gain (
      .clk_i (clk_i),
      .data_i(err),
      .data_o(err_gain)
  );

  // Variance: V' = (V (2^K - 1) + e^2 + 2^(K-1)) >>> K
  bhr_rls_pp #(
      .A_W     (ErrW),
      .A_SIGNED(1'b1),
      .B_W     (ErrW),
      .B_SIGNED(1'b1),
      .WIDTH   (VarTreeW)
  ) u_var_pp (
      .a_i   (err),
      .b_i   (err),
      .rows_o(var_rows[VarRows-1-:ErrW+1])
  );

  assign var_rows[2] = VarTreeW'(ride_error.s2) << ride_error.k;
  assign var_rows[1] = ~VarTreeW'(ride_error.s2);
  assign var_rows[0] = (VarTreeW'(1) << (ride_error.k - 1'b1)) | VarTreeW'(1);

  bhr_rls_csa #(
      .ROWS (VarRows),
      .WIDTH(VarTreeW)
  ) u_var_tree (
      .rows_i (var_rows),
      .sum_o  (var_sum_d),
      .carry_o(var_carry_d)
  );

  always_ff @(posedge clk_i) begin
    var_sum_q   <= var_sum_d;
    var_carry_q <= var_carry_d;
  end

  bhr_rls_add #(
      .WIDTH   (VarTreeW),
      .SEGMENTS(VarSumStage - ErrorStage - 1),
      .DROP    (FORGET_K_MIN)
  ) u_var_add (
      .clk_i(clk_i),
      .a_i  (var_sum_q),
      .b_i  (var_carry_q),
      .sum_o(var_total)
  );

  // Compare V' with its bounds, in halves
  assign var_shifted = var_total >> (k_var - FORGET_K_W'(FORGET_K_MIN));

  always_ff @(posedge clk_i) begin
    var_value_q <= var_shifted[VAR_W-1:0];
    var_check_q.above <= |var_shifted[VarRawW-1:VAR_W];
    var_check_q.floor_high_less <= var_shifted[VAR_W-1:HalfVar] < var_bounds[VAR_W-1:HalfVar];
    var_check_q.floor_high_equal <= var_shifted[VAR_W-1:HalfVar] == var_bounds[VAR_W-1:HalfVar];
    var_check_q.floor_low_less <= var_shifted[HalfVar-1:0] < var_bounds[HalfVar-1:0];
    var_check_q.ceil_high_greater <=
        var_shifted[VAR_W-1:HalfVar] > var_bounds[VAR_W+HalfVar+:HalfVar];
    var_check_q.ceil_high_equal <=
        var_shifted[VAR_W-1:HalfVar] == var_bounds[VAR_W+HalfVar+:HalfVar];
    var_check_q.ceil_low_greater <= var_shifted[HalfVar-1:0] > var_bounds[VAR_W+:HalfVar];
  end

  always_ff @(posedge clk_i) begin
    var_low_q <= !var_check_q.above && (var_check_q.floor_high_less ||
                                        var_check_q.floor_high_equal && var_check_q.floor_low_less);
    var_high_q <= var_check_q.above || var_check_q.ceil_high_greater ||
        var_check_q.ceil_high_equal && var_check_q.ceil_low_greater;
    var_value_check <= var_value_q;
  end

  bhr_rls_delay #(
      .WIDTH(VAR_W + 1),
      .DEPTH(OutStage - 1 - VarCheckStage)
  ) u_var_out (
      .clk_i (clk_i),
      .data_i({var_low_q || var_high_q, var_value_check}),
      .data_o({var_bad_out, var_out})
  );

  // P x, the quadratic form, the reciprocal and the gain
  bhr_rls_gain #(
      .X_W    (XW),
      .LATENCY(GainStage - RegressorStage)
  ) u_gain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_q[RegressorStage-1]),
      .x_i            (x_q[2:1]),
      .p_i            (p_regressor),
      .k_i            (ride_regressor.k),
      .pi_o           (pi_gain),
      .gain_o         (gain),
      .quad_negative_o(quad_negative_gain)
  );

  bhr_rls_delay #(
      .WIDTH(1),
      .DEPTH(OutStage - 1 - GainStage)
  ) u_quad_negative_out (
      .clk_i (clk_i),
      .data_i(quad_negative_gain),
      .data_o(quad_negative_out)
  );

  // Taps: T_j' = (T_j 2^14 + g_j e + 2^13) >>> 14
  for (genvar index = 0; index < 2; index++) begin : g_tap
    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(1'b1),
        .B_W     (ErrW),
        .B_SIGNED(1'b1),
        .WIDTH   (TapTreeW)
    ) u_pp (
        .a_i   (gain[index]),
        .b_i   (err_gain),
        .rows_o(tap_rows[index][TapRows-1:2])
    );

    assign tap_rows[index][1] = TapTreeW'(index == 0 ? ride_gain.t1 : ride_gain.t2) << TapShift;
    assign tap_rows[index][0] = TapRound;

    bhr_rls_csa #(
        .ROWS (TapRows),
        .WIDTH(TapTreeW)
    ) u_tree (
        .rows_i (tap_rows[index]),
        .sum_o  (tap_sum_d[index]),
        .carry_o(tap_carry_d[index])
    );

    bhr_rls_add #(
        .WIDTH   (TapTreeW),
        .SEGMENTS(TapSumStage - GainStage - 1),
        .DROP    (TapShift)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (tap_sum_q[index]),
        .b_i  (tap_carry_q[index]),
        .sum_o(tap_raw[index])
    );

    // Diverge on a tap magnitude of one or more
    assign tap_bad_d[index] = !(&tap_raw[index][TapTreeW-1:TapShift+RLS_TAP_FRAC] ||
                                !(|tap_raw[index][TapTreeW-1:TapShift+RLS_TAP_FRAC])) ||
        tap_raw[index][TapTreeW-1] && !(|tap_raw[index][TapShift+RLS_TAP_FRAC-1:TapShift]);
  end

  always_ff @(posedge clk_i) begin
    tap_sum_q   <= tap_sum_d;
    tap_carry_q <= tap_carry_d;
  end

  always_ff @(posedge clk_i) begin
    tap_bad_q <= tap_bad_d;
    for (int unsigned index = 0; index < 2; index++) begin
      tap_q[index] <= tap_raw[index][TapShift+:RLS_TAP_W];
    end
  end

  bhr_rls_delay #(
      .WIDTH(2 + 2 * RLS_TAP_W),
      .DEPTH(OutStage - 1 - TapCheckStage)
  ) u_tap_out (
      .clk_i (clk_i),
      .data_i({tap_bad_q, tap_q}),
      .data_o({tap_bad_out, tap_out})
  );

  // P and its limits
  bhr_rls_pupdate #(
      .LATENCY(PCheckStage - GainStage)
  ) u_pupdate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[GainStage-1]),
      .gain_i   (gain),
      .pi_i     (pi_gain),
      .p_i      (p_gain),
      .k_i      (ride_gain.k),
      .p_limit_i(p_limit_gain),
      .p_o      (p_next),
      .bad_o    (p_bad)
  );

  // Decide divergence and build the entry to write
  always_comb begin
    diverge_d   = quad_negative_out || |tap_bad_out || var_bad_out || p_bad;

    state_d.t1  = tap_out[0];
    state_d.t2  = tap_out[1];
    state_d.m0  = mean_out[0];
    state_d.m1  = mean_out[1];
    state_d.m2  = mean_out[2];
    state_d.s2  = var_out;
    state_d.p11 = p_next[0];
    state_d.p12 = p_next[1];
    state_d.p22 = p_next[2];
    if (diverge_d) begin
      state_d.t1  = ride_out.t1;
      state_d.t2  = ride_out.t2;
      state_d.m0  = ride_out.m0;
      state_d.m1  = ride_out.m1;
      state_d.m2  = ride_out.m2;
      state_d.s2  = ride_out.s2;
      state_d.p11 = ride_out.delta;
      state_d.p12 = '0;
      state_d.p22 = ride_out.delta;
    end
  end

  always_ff @(posedge clk_i) begin
    state_out_q   <= state_d;
    diverge_out_q <= diverge_d;
    side_out_q    <= ride_out.side;
  end

  // Pad to the write-back cycle
  bhr_rls_delay #(
      .WIDTH(RLS_STATE_W + 1 + SIDE_W),
      .DEPTH(Latency - OutStage)
  ) u_pad (
      .clk_i (clk_i),
      .data_i({state_out_q, diverge_out_q, side_out_q}),
      .data_o({state_o, diverge_o, side_o})
  );

  assign valid_o = valid_q[Latency-1];

  // Shift the source means by K a stage ahead of their update
  // The shift and the rounding constant are registered with the noise samples, so that the mean
  // tree starts from registers.
  always_ff @(posedge clk_i) begin
    mean_shifted_q[0] <= MeanTreeW'(source_q.m0) << k_q;
    mean_shifted_q[1] <= MeanTreeW'(source_q.m1) << k_q;
    mean_shifted_q[2] <= MeanTreeW'(source_q.m2) << k_q;
    mean_round_q <= MeanTreeW'(1) << (k_q - 1'b1);
  end

  // Check the stage plan and the formats
  `BHR_ASSERT_INIT(StagePlan_A, OutStage < Latency && PCheckStage == OutStage - 1)
  `BHR_ASSERT_INIT(VarFraction_A, VAR_FRAC == 2 * RLS_X_FRAC)

  // Check the handshake and the controls
  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(Latency_A, valid_i |-> ##(Latency) valid_o)
  `BHR_ASSERT(NoExtraValid_A, !valid_i |-> ##(Latency) !valid_o)
  `BHR_ASSERT(
      ForgetRange_A,
      valid_i |-> forget_k_i >= FORGET_K_W'(FORGET_K_MIN) && forget_k_i <= FORGET_K_W'(FORGET_K_MAX))
  `BHR_ASSERT_KNOWN(OutputKnown_A, valid_o ? {state_o, diverge_o} : '0)

  // Check that a kept tap or variance fits its field, against the plain comparisons
  for (genvar index = 0; index < 2; index++) begin : g_tap_check
    `BHR_ASSERT(TapFits_A,
                valid_q[TapSumStage-1] && !tap_bad_d[index] |-> longint'($signed(
                    tap_raw[index]
                )) > -TapTop && longint'($signed(
                    tap_raw[index]
                )) < TapTop)
  end
  `BHR_ASSERT(VarFits_A,
              valid_q[VarSumStage-1] && longint'(var_shifted) >= VarTop |-> ##2 var_high_q)
  `BHR_ASSERT(DivergeWrite_A,
              valid_o && diverge_o |-> state_o.p12 == '0 && state_o.p11 == state_o.p22)

  // Cover the other causes of divergence
  `BHR_COVER(Tap1Bad_C, valid_q[TapSumStage-1] && tap_bad_d[0])
  `BHR_COVER(Tap2Bad_C, valid_q[TapSumStage-1] && tap_bad_d[1])
  `BHR_COVER(VarLow_C, valid_q[VarCheckStage-1] && var_low_q)
  `BHR_COVER(VarHigh_C, valid_q[VarCheckStage-1] && var_high_q)

  // Check the early shift of the means against the fields that ride along
  for (genvar index = 0; index < 3; index++) begin : g_mean_check
    logic [MeanTreeW-1:0] source_mean;

    assign source_mean = index == 0 ? MeanTreeW'(ride_noise.m0) :
        index == 1 ? MeanTreeW'(ride_noise.m1) : MeanTreeW'(ride_noise.m2);

    `BHR_ASSERT(MeanShift_A,
                valid_q[NoiseStage-1] |-> mean_shifted_q[index] == source_mean << ride_noise.k)
  end
  `BHR_ASSERT(MeanRound_A,
              valid_q[NoiseStage-1] |-> mean_round_q == MeanTreeW'(1) << (ride_noise.k - 1'b1))

endmodule
