// RLS update arithmetic

`include "bhr_assert.svh"

module bhr_rls_math
  import bhr_pkg::*;
  import bhr_conv_pkg::*;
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
  localparam int unsigned MeanStage = 5;
  localparam int unsigned ErrorStage = 6;
  localparam int unsigned PiStage = 7;
  localparam int unsigned VarSumStage = 9;
  localparam int unsigned VarCheckStage = 11;
  localparam int unsigned QuadStage = 10;
  localparam int unsigned RecipStage = 13;
  localparam int unsigned GainStage = 17;
  localparam int unsigned TapSumStage = 20;
  localparam int unsigned TapCheckStage = 21;
  localparam int unsigned PFirstStage = 21;
  localparam int unsigned PNextStage = 23;
  localparam int unsigned PCompareStage = 24;
  localparam int unsigned OutStage = 25;

  // Binary points
  localparam int unsigned XShift = RLS_NOISE_SHIFT;
  localparam int unsigned PredShift = RLS_TAP_FRAC;
  localparam int unsigned PiShift = RLS_P_FRAC + RLS_X_FRAC - RLS_PI_FRAC;
  localparam int unsigned TapShift = RLS_GAIN_FRAC + RLS_X_FRAC - RLS_TAP_FRAC;
  localparam int unsigned PShift = RLS_GAIN_FRAC + RLS_PI_FRAC - RLS_P_FRAC;

  // Widths that hold every value the inputs can produce
  localparam int unsigned NoiseW = RLS_MEAN_W + 1;
  localparam int unsigned XW = NoiseW - XShift;
  localparam int unsigned ErrW = 17;
  localparam int unsigned ErrTreeW = ErrW + PredShift;
  localparam int unsigned PiTreeW = RLS_P_W + XW;
  localparam int unsigned QuadTreeW = RLS_P_W + XW;
  localparam int unsigned QuadDrop = RLS_S_FRAC - FORGET_K_MAX + FORGET_K_MIN;
  localparam int unsigned QuadKeptW = QuadTreeW - QuadDrop;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ShiftMin = 5;
  localparam int unsigned GainTreeW = RLS_P_W + CONV_RECIP_W;
  localparam int unsigned GainRawW = GainTreeW - ShiftMin;
  localparam int unsigned TapTreeW = RLS_P_W + ErrW - 1;
  localparam int unsigned PTreeW = 2 * RLS_P_W;
  localparam int unsigned P1W = PTreeW - PShift;
  localparam int unsigned PNextTreeW = P1W + FORGET_K_MAX;
  localparam int unsigned PNextW = PNextTreeW - FORGET_K_MIN;
  localparam int unsigned VarTreeW = VAR_W + FORGET_K_MAX + 2;
  localparam int unsigned VarRawW = VarTreeW - FORGET_K_MIN;
  localparam int unsigned MeanTreeW = RLS_MEAN_W + FORGET_K_MAX + 1;
  localparam int unsigned MeanRawW = MeanTreeW - FORGET_K_MIN;
  localparam int unsigned HalfP = RLS_P_W / 2;
  localparam int unsigned HalfVar = VAR_W / 2;

  // Rows of the multiplier trees
  localparam int unsigned ErrRows = 2 * (XW + 1) + 2;
  localparam int unsigned PiRows = 2 * (XW + 1) + 1;
  localparam int unsigned QuadRows = 2 * (XW + 1);
  localparam int unsigned VarRows = ErrW + 1 + 3;
  localparam int unsigned GainRows = CONV_RECIP_W + 2;
  localparam int unsigned TapRows = ErrW + 1 + 2;
  localparam int unsigned PRows = RLS_P_W + 1;

  localparam logic signed [NoiseW-1:0] XRound = NoiseW'(2 ** (XShift - 1));
  localparam logic [ErrTreeW-1:0] ErrRound = ErrTreeW'(2 ** (PredShift - 1) - 1);
  localparam logic [PiTreeW-1:0] PiRound = PiTreeW'(2 ** (PiShift - 1));
  localparam logic [TapTreeW-1:0] TapRound = TapTreeW'(2 ** (TapShift - 1));
  // Rounding of A1 = A - ((g pi + 2^23) >>> 24), with the product negated as ~sum + ~carry + 2
  localparam logic [PTreeW-1:0] PRound = PTreeW'(2 ** (PShift - 1) + 1);

  localparam logic [RLS_P_W-1:0] PMax = {1'b0, {(RLS_P_W - 1) {1'b1}}};
  localparam logic [RLS_P_W-1:0] PMin = {1'b1, {(RLS_P_W - 1) {1'b0}}};
  localparam logic [RLS_MEAN_W-1:0] MeanMax = {1'b0, {(RLS_MEAN_W - 1) {1'b1}}};
  localparam logic [RLS_MEAN_W-1:0] MeanMin = {1'b1, {(RLS_MEAN_W - 1) {1'b0}}};

  // Checks on the P limit of A' and C'
  typedef struct packed {
    logic negative;
    logic above;
    logic high_greater;
    logic high_equal;
    logic low_greater;
  } limit_check_t;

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

  // Source fields that ride to the write-back
  typedef struct packed {
    logic signed [RLS_TAP_W-1:0] t2;
    logic signed [RLS_TAP_W-1:0] t1;
    logic signed [RLS_MEAN_W-1:0] m2;
    logic signed [RLS_MEAN_W-1:0] m1;
    logic signed [RLS_MEAN_W-1:0] m0;
    logic [VAR_W-1:0] s2;
  } kept_t;

  // The entry fields that the update rewrites
  typedef struct packed {
    logic signed [2:0][RLS_MEAN_W-1:0] means;
    logic [VAR_W-1:0] variance;
    logic signed [1:0][RLS_TAP_W-1:0] taps;
  } update_t;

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
  kept_t kept_in;
  kept_t kept_noise;
  kept_t kept_regressor;
  kept_t kept_error;
  kept_t kept_gain;
  kept_t kept_out;
  logic [3*RLS_P_W-1:0] p_source_regressor;
  logic [3*RLS_P_W-1:0] p_source_gain;
  logic [FORGET_K_W-1:0] k_noise;
  logic [FORGET_K_W-1:0] k_mean;
  logic [FORGET_K_W-1:0] k_error;
  logic [FORGET_K_W-1:0] k_var_sum;
  logic [FORGET_K_W-1:0] k_quad;
  logic [FORGET_K_W-1:0] k_p_first;
  logic [FORGET_K_W-1:0] k_p_next;
  logic [2*VAR_W-1:0] var_bounds;
  logic [RLS_P_W-1:0] p_limit_next;
  logic [RLS_P_W-1:0] delta_out;
  logic [SIDE_W-1:0] side_out;

  // Noise and regressor
  logic signed [2:0][NoiseW-1:0] noise_d;
  logic signed [2:0][NoiseW-1:0] noise_q;
  logic signed [2:0][XW-1:0] x_d;
  logic signed [2:0][XW-1:0] x_q;
  logic signed [2:1][XW-1:0] x_negated_d;
  logic signed [2:1][XW-1:0] x_negated_q;
  logic signed [2:1][XW-1:0] x_pi;

  // Means
  logic [2:0][MeanTreeW-1:0] mean_sum;
  logic [2:0][MeanTreeW-1:0] mean_carry;
  logic [2:0][MeanTreeW-1:FORGET_K_MIN] mean_total;
  logic signed [2:0][RLS_MEAN_W-1:0] mean_d;
  logic signed [2:0][RLS_MEAN_W-1:0] mean_q;
  logic signed [2:0][RLS_MEAN_W-1:0] mean_out;
  logic [2:0] mean_saturated;

  // Prediction error and P x
  logic [ErrRows-1:0][ErrTreeW-1:0] err_rows;
  logic [ErrTreeW-1:0] err_sum_d;
  logic [ErrTreeW-1:0] err_carry_d;
  logic [ErrTreeW-1:0] err_sum_q;
  logic [ErrTreeW-1:0] err_carry_q;
  logic signed [ErrW-1:0] err;
  logic signed [ErrW-1:0] err_gain;
  logic [1:0][PiRows-1:0][PiTreeW-1:0] pi_rows;
  logic [1:0][PiTreeW-1:0] pi_sum_d;
  logic [1:0][PiTreeW-1:0] pi_carry_d;
  logic [1:0][PiTreeW-1:0] pi_sum_q;
  logic [1:0][PiTreeW-1:0] pi_carry_q;
  logic [1:0][PiTreeW-1:PiShift] pi_raw;
  logic signed [1:0][RLS_P_W-1:0] pi_d;
  logic signed [1:0][RLS_P_W-1:0] pi_q;
  logic signed [1:0][RLS_P_W-1:0] pi_recip;
  logic signed [1:0][RLS_P_W-1:0] pi_gain;
  logic [1:0] pi_saturated;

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

  // Quadratic form and reciprocal
  logic [QuadRows-1:0][QuadTreeW-1:0] quad_rows;
  logic [QuadTreeW-1:0] quad_sum_d;
  logic [QuadTreeW-1:0] quad_carry_d;
  logic [QuadTreeW-1:0] quad_sum_q;
  logic [QuadTreeW-1:0] quad_carry_q;
  logic [QuadTreeW-1:QuadDrop] quad_total;
  logic quad_negative_out;
  logic quad_negative_recip;
  logic [CONV_RECIP_W-1:0] recip;
  logic [ShiftW-1:0] gain_shift;
  logic [ShiftW-1:0] gain_shift_raw;

  // Gain
  logic [1:0][GainRows-1:0][GainTreeW-1:0] gain_rows;
  logic [GainTreeW-1:0] gain_round;
  logic [1:0][GainTreeW-1:0] gain_sum_d;
  logic [1:0][GainTreeW-1:0] gain_carry_d;
  logic [1:0][GainTreeW-1:0] gain_sum_q;
  logic [1:0][GainTreeW-1:0] gain_carry_q;
  logic [1:0][GainTreeW-1:ShiftMin] gain_raw;
  logic signed [1:0][GainRawW-1:0] gain_shifted;
  logic signed [1:0][RLS_P_W-1:0] gain_d;
  logic signed [1:0][RLS_P_W-1:0] gain_q;
  logic [1:0] gain_saturated;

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

  // P: the three products are g1 pi1, g1 pi2 and g2 pi2 for A, B and C
  logic [2:0][RLS_P_W-1:0] p_source;
  logic signed [2:0][RLS_P_W-1:0] p_gain;
  logic signed [2:0][RLS_P_W-1:0] p_pi;
  logic [2:0][PRows-1:0][PTreeW-1:0] p_rows;
  logic [2:0][PTreeW-1:0] p_sum_d;
  logic [2:0][PTreeW-1:0] p_carry_d;
  logic [2:0][PTreeW-1:0] p_sum_q;
  logic [2:0][PTreeW-1:0] p_carry_q;
  logic [2:0][PTreeW-1:0] p_first_sum;
  logic [2:0][PTreeW-1:0] p_first_carry;
  logic [2:0][PTreeW-1:PShift] p_first;
  logic [2:0][PNextTreeW-1:0] p_next_sum;
  logic [2:0][PNextTreeW-1:0] p_next_carry;
  logic [2:0][PNextTreeW-1:FORGET_K_MIN] p_next_raw;
  logic signed [2:0][PNextW-1:0] p_next;
  limit_check_t [1:0] limit_check_q;
  logic cross_bad_q;
  logic [1:0] p_negative;
  logic [1:0] p_over_limit;
  logic [2:0][RLS_P_W-1:0] p_value_q;

  // Write-back
  logic diverge_d;
  logic p_bad;
  bhr_rls_state_t state_d;
  logic [RLS_STATE_W-1:0] state_out;
  logic diverge_out_q;
  bhr_rls_state_t state_out_q;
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

  assign kept_in.t1 = source_q.t1;
  assign kept_in.t2 = source_q.t2;
  assign kept_in.m0 = source_q.m0;
  assign kept_in.m1 = source_q.m1;
  assign kept_in.m2 = source_q.m2;
  assign kept_in.s2 = source_q.s2;

  // Carry the source fields and controls to the stages that use them
  bhr_rls_delay #(
      .WIDTH($bits(kept_t)),
      .DEPTH(NoiseStage - InStage)
  ) u_kept_noise (
      .clk_i (clk_i),
      .data_i(kept_in),
      .data_o(kept_noise)
  );

  bhr_rls_delay #(
      .WIDTH($bits(kept_t)),
      .DEPTH(RegressorStage - NoiseStage)
  ) u_kept_regressor (
      .clk_i (clk_i),
      .data_i(kept_noise),
      .data_o(kept_regressor)
  );

  bhr_rls_delay #(
      .WIDTH($bits(kept_t)),
      .DEPTH(ErrorStage - RegressorStage)
  ) u_kept_error (
      .clk_i (clk_i),
      .data_i(kept_regressor),
      .data_o(kept_error)
  );

  bhr_rls_delay #(
      .WIDTH($bits(kept_t)),
      .DEPTH(GainStage - ErrorStage)
  ) u_kept_gain (
      .clk_i (clk_i),
      .data_i(kept_error),
      .data_o(kept_gain)
  );

  bhr_rls_delay #(
      .WIDTH($bits(kept_t)),
      .DEPTH(OutStage - 1 - GainStage)
  ) u_kept_out (
      .clk_i (clk_i),
      .data_i(kept_gain),
      .data_o(kept_out)
  );

  bhr_rls_delay #(
      .WIDTH(3 * RLS_P_W),
      .DEPTH(RegressorStage - InStage)
  ) u_p_source_regressor (
      .clk_i (clk_i),
      .data_i({source_q.p22, source_q.p12, source_q.p11}),
      .data_o(p_source_regressor)
  );

  bhr_rls_delay #(
      .WIDTH(3 * RLS_P_W),
      .DEPTH(GainStage + 1 - RegressorStage)
  ) u_p_source_gain (
      .clk_i (clk_i),
      .data_i(p_source_regressor),
      .data_o(p_source_gain)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(NoiseStage - InStage)
  ) u_k_noise (
      .clk_i (clk_i),
      .data_i(k_q),
      .data_o(k_noise)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(MeanStage - 1 - NoiseStage)
  ) u_k_mean (
      .clk_i (clk_i),
      .data_i(k_noise),
      .data_o(k_mean)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(ErrorStage - MeanStage + 1)
  ) u_k_error (
      .clk_i (clk_i),
      .data_i(k_mean),
      .data_o(k_error)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(VarSumStage - ErrorStage)
  ) u_k_var_sum (
      .clk_i (clk_i),
      .data_i(k_error),
      .data_o(k_var_sum)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(QuadStage - VarSumStage)
  ) u_k_quad (
      .clk_i (clk_i),
      .data_i(k_var_sum),
      .data_o(k_quad)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(PFirstStage - QuadStage)
  ) u_k_p_first (
      .clk_i (clk_i),
      .data_i(k_quad),
      .data_o(k_p_first)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(PNextStage - PFirstStage)
  ) u_k_p_next (
      .clk_i (clk_i),
      .data_i(k_p_first),
      .data_o(k_p_next)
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
      .DEPTH(PNextStage - InStage)
  ) u_p_limit (
      .clk_i (clk_i),
      .data_i(p_limit_q),
      .data_o(p_limit_next)
  );

  bhr_rls_delay #(
      .WIDTH(RLS_P_W),
      .DEPTH(OutStage - 1 - InStage)
  ) u_delta (
      .clk_i (clk_i),
      .data_i(delta_q),
      .data_o(delta_out)
  );

  bhr_rls_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(OutStage - 1 - InStage)
  ) u_side (
      .clk_i (clk_i),
      .data_i(side_q),
      .data_o(side_out)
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
  // -x = (~N + 2^9) >>> 10 has the same carry chain as x, so it costs no extra stage.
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
  for (genvar index = 0; index < 3; index++) begin : g_mean
    logic signed [RLS_MEAN_W-1:0] source_mean;
    logic [2:0][MeanTreeW-1:0] rows;
    logic signed [MeanRawW-1:0] shifted;
    logic saturated;
    logic signed [RLS_MEAN_W-1:0] mean;

    assign source_mean = index == 0 ? kept_noise.m0 : index == 1 ? kept_noise.m1 : kept_noise.m2;
    assign rows[0] = MeanTreeW'(source_mean) << k_noise;
    assign rows[1] = MeanTreeW'($signed(noise_q[index]));
    assign rows[2] = MeanTreeW'(1) << (k_noise - 1'b1);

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
        .SEGMENTS(2),
        .DROP    (FORGET_K_MIN)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (mean_sum[index]),
        .b_i  (mean_carry[index]),
        .sum_o(mean_total[index])
    );

    // Shift and saturate
    always_comb begin
      shifted   = $signed(mean_total[index]) >>> (k_mean - FORGET_K_W'(FORGET_K_MIN));
      saturated = !(&shifted[MeanRawW-1:RLS_MEAN_W-1]) && |shifted[MeanRawW-1:RLS_MEAN_W-1];
      if (!saturated) begin
        mean = shifted[RLS_MEAN_W-1:0];
      end else if (shifted[MeanRawW-1]) begin
        mean = MeanMin;
      end else begin
        mean = MeanMax;
      end
    end

    assign mean_saturated[index] = saturated;
    assign mean_d[index] = mean;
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
      .a_i   (kept_regressor.t1),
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
      .a_i   (kept_regressor.t2),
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

  // P x: pi1 = A x1 + B x2 and pi2 = B x1 + C x2, both plus 2^11
  for (genvar index = 0; index < 2; index++) begin : g_pi
    logic [RLS_P_W-1:0] first_coef;
    logic [RLS_P_W-1:0] second_coef;

    assign first_coef  = index == 0 ? p_source_regressor[0+:RLS_P_W] :
        p_source_regressor[RLS_P_W+:RLS_P_W];
    assign second_coef = index == 0 ? p_source_regressor[RLS_P_W+:RLS_P_W] :
        p_source_regressor[2*RLS_P_W+:RLS_P_W];

    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(index == 1),
        .B_W     (XW),
        .B_SIGNED(1'b1),
        .WIDTH   (PiTreeW)
    ) u_pp1 (
        .a_i   (first_coef),
        .b_i   (x_q[1]),
        .rows_o(pi_rows[index][PiRows-1-:XW+1])
    );

    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(index == 0),
        .B_W     (XW),
        .B_SIGNED(1'b1),
        .WIDTH   (PiTreeW)
    ) u_pp2 (
        .a_i   (second_coef),
        .b_i   (x_q[2]),
        .rows_o(pi_rows[index][PiRows-1-(XW+1)-:XW+1])
    );

    assign pi_rows[index][0] = PiRound;

    bhr_rls_csa #(
        .ROWS (PiRows),
        .WIDTH(PiTreeW)
    ) u_tree (
        .rows_i (pi_rows[index]),
        .sum_o  (pi_sum_d[index]),
        .carry_o(pi_carry_d[index])
    );
  end

  always_ff @(posedge clk_i) begin
    err_sum_q   <= err_sum_d;
    err_carry_q <= err_carry_d;
    pi_sum_q    <= pi_sum_d;
    pi_carry_q  <= pi_carry_d;
  end

  bhr_rls_add #(
      .WIDTH   (ErrTreeW),
      .SEGMENTS(2),
      .DROP    (PredShift)
  ) u_err_add (
      .clk_i(clk_i),
      .a_i  (err_sum_q),
      .b_i  (err_carry_q),
      .sum_o(err)
  );

  for (genvar index = 0; index < 2; index++) begin : g_pi_add
    bhr_rls_add #(
        .WIDTH   (PiTreeW),
        .SEGMENTS(2),
        .DROP    (PiShift)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (pi_sum_q[index]),
        .b_i  (pi_carry_q[index]),
        .sum_o(pi_raw[index])
    );
  end

  // Saturate P x to 32 bits
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      pi_saturated[index] = !(&pi_raw[index][PiTreeW-1:PiShift+RLS_P_W-1]) &&
          |pi_raw[index][PiTreeW-1:PiShift+RLS_P_W-1];
      if (!pi_saturated[index]) begin
        pi_d[index] = pi_raw[index][PiShift+:RLS_P_W];
      end else if (pi_raw[index][PiTreeW-1]) begin
        pi_d[index] = PMin;
      end else begin
        pi_d[index] = PMax;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pi_q <= pi_d;
  end

  bhr_rls_delay #(
      .WIDTH(2 * XW),
      .DEPTH(PiStage - RegressorStage)
  ) u_x_pi (
      .clk_i (clk_i),
      .data_i({x_q[2], x_q[1]}),
      .data_o(x_pi)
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

  assign var_rows[2] = VarTreeW'(kept_error.s2) << k_error;
  assign var_rows[1] = ~VarTreeW'(kept_error.s2);
  assign var_rows[0] = (VarTreeW'(1) << (k_error - 1'b1)) | VarTreeW'(1);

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
      .SEGMENTS(2),
      .DROP    (FORGET_K_MIN)
  ) u_var_add (
      .clk_i(clk_i),
      .a_i  (var_sum_q),
      .b_i  (var_carry_q),
      .sum_o(var_total)
  );

  // Compare V' with its bounds, in halves
  always_comb begin
    var_shifted = var_total >> (k_var_sum - FORGET_K_W'(FORGET_K_MIN));
  end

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

  // Quadratic form s = x1 pi1 + x2 pi2
  bhr_rls_pp #(
      .A_W     (RLS_P_W),
      .A_SIGNED(1'b1),
      .B_W     (XW),
      .B_SIGNED(1'b1),
      .WIDTH   (QuadTreeW)
  ) u_quad_pp1 (
      .a_i   (pi_q[0]),
      .b_i   (x_pi[1]),
      .rows_o(quad_rows[QuadRows-1-:XW+1])
  );

  bhr_rls_pp #(
      .A_W     (RLS_P_W),
      .A_SIGNED(1'b1),
      .B_W     (XW),
      .B_SIGNED(1'b1),
      .WIDTH   (QuadTreeW)
  ) u_quad_pp2 (
      .a_i   (pi_q[1]),
      .b_i   (x_pi[2]),
      .rows_o(quad_rows[XW:0])
  );

  bhr_rls_csa #(
      .ROWS (QuadRows),
      .WIDTH(QuadTreeW)
  ) u_quad_tree (
      .rows_i (quad_rows),
      .sum_o  (quad_sum_d),
      .carry_o(quad_carry_d)
  );

  always_ff @(posedge clk_i) begin
    quad_sum_q   <= quad_sum_d;
    quad_carry_q <= quad_carry_d;
  end

  bhr_rls_add #(
      .WIDTH   (QuadTreeW),
      .SEGMENTS(2),
      .DROP    (QuadDrop)
  ) u_quad_add (
      .clk_i(clk_i),
      .a_i  (quad_sum_q),
      .b_i  (quad_carry_q),
      .sum_o(quad_total)
  );

  // Denominator and reciprocal
  bhr_rls_recip #(
      .S_W    (QuadKeptW),
      .S_DROP (QuadDrop),
      .SHIFT_W(ShiftW)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .check_i(valid_q[QuadStage-1] && !quad_total[QuadTreeW-1]),
      .s_i    (quad_total),
      .k_i    (k_quad),
      .recip_o(recip),
      .shift_o(gain_shift_raw)
  );

  bhr_rls_delay #(
      .WIDTH(1),
      .DEPTH(RecipStage - QuadStage)
  ) u_quad_negative_recip (
      .clk_i (clk_i),
      .data_i(quad_total[QuadTreeW-1]),
      .data_o(quad_negative_recip)
  );

  bhr_rls_delay #(
      .WIDTH(1),
      .DEPTH(OutStage - 1 - RecipStage)
  ) u_quad_negative_out (
      .clk_i (clk_i),
      .data_i(quad_negative_recip),
      .data_o(quad_negative_out)
  );

  bhr_rls_delay #(
      .WIDTH(2 * RLS_P_W),
      .DEPTH(RecipStage - PiStage)
  ) u_pi_recip (
      .clk_i (clk_i),
      .data_i(pi_q),
      .data_o(pi_recip)
  );

  // Gain: g_j = sat32((pi_j R + 2^(h-1)) >>> h)
  assign gain_round = GainTreeW'(1) << (gain_shift_raw - 1'b1);

  for (genvar index = 0; index < 2; index++) begin : g_gain
    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(1'b1),
        .B_W     (CONV_RECIP_W),
        .B_SIGNED(1'b0),
        .WIDTH   (GainTreeW)
    ) u_pp (
        .a_i   (pi_recip[index]),
        .b_i   (recip),
        .rows_o(gain_rows[index][GainRows-1:1])
    );

    assign gain_rows[index][0] = gain_round;

    bhr_rls_csa #(
        .ROWS (GainRows),
        .WIDTH(GainTreeW)
    ) u_tree (
        .rows_i (gain_rows[index]),
        .sum_o  (gain_sum_d[index]),
        .carry_o(gain_carry_d[index])
    );
  end

  always_ff @(posedge clk_i) begin
    gain_sum_q   <= gain_sum_d;
    gain_carry_q <= gain_carry_d;
  end

  for (genvar index = 0; index < 2; index++) begin : g_gain_add
    bhr_rls_add #(
        .WIDTH   (GainTreeW),
        .SEGMENTS(2),
        .DROP    (ShiftMin)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (gain_sum_q[index]),
        .b_i  (gain_carry_q[index]),
        .sum_o(gain_raw[index])
    );
  end

  bhr_rls_delay #(
      .WIDTH(ShiftW),
      .DEPTH(GainStage - 1 - RecipStage)
  ) u_gain_shift (
      .clk_i (clk_i),
      .data_i(gain_shift_raw),
      .data_o(gain_shift)
  );

  // Shift and saturate the gains
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      gain_shifted[index] = $signed(gain_raw[index]) >>> (gain_shift - ShiftW'(ShiftMin));
      gain_saturated[index] = !(&gain_shifted[index][GainRawW-1:RLS_P_W-1]) &&
          |gain_shifted[index][GainRawW-1:RLS_P_W-1];
      if (!gain_saturated[index]) begin
        gain_d[index] = gain_shifted[index][RLS_P_W-1:0];
      end else if (gain_shifted[index][GainRawW-1]) begin
        gain_d[index] = PMin;
      end else begin
        gain_d[index] = PMax;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    gain_q <= gain_d;
  end

  bhr_rls_delay #(
      .WIDTH(ErrW),
      .DEPTH(GainStage - ErrorStage)
  ) u_err_gain (
      .clk_i (clk_i),
      .data_i(err),
      .data_o(err_gain)
  );

  bhr_rls_delay #(
      .WIDTH(2 * RLS_P_W),
      .DEPTH(GainStage - RecipStage)
  ) u_pi_gain (
      .clk_i (clk_i),
      .data_i(pi_recip),
      .data_o(pi_gain)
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
        .a_i   (gain_q[index]),
        .b_i   (err_gain),
        .rows_o(tap_rows[index][TapRows-1:2])
    );

    assign tap_rows[index][1] = TapTreeW'(index == 0 ? kept_gain.t1 : kept_gain.t2) << TapShift;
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
        .SEGMENTS(2),
        .DROP    (TapShift)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (tap_sum_q[index]),
        .b_i  (tap_carry_q[index]),
        .sum_o(tap_raw[index])
    );

    // A tap of magnitude one or more diverges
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

  // P first step: A1 = (A 2^24 - g1 pi1 + 2^23 - 1) >>> 24, likewise B1 and C1
  assign p_source = p_source_gain;
  assign p_gain = {gain_q[1], gain_q[0], gain_q[0]};
  assign p_pi = {pi_gain[1], pi_gain[1], pi_gain[0]};

  for (genvar index = 0; index < 3; index++) begin : g_p_first
    logic [3:0][PTreeW-1:0] rows;

    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(1'b1),
        .B_W     (RLS_P_W),
        .B_SIGNED(1'b1),
        .WIDTH   (PTreeW)
    ) u_pp (
        .a_i   (p_gain[index]),
        .b_i   (p_pi[index]),
        .rows_o(p_rows[index])
    );

    bhr_rls_csa #(
        .ROWS (PRows),
        .WIDTH(PTreeW)
    ) u_tree (
        .rows_i (p_rows[index]),
        .sum_o  (p_sum_d[index]),
        .carry_o(p_carry_d[index])
    );

    // Negate the product in carry-save form and add the source field
    assign rows[3] = ~p_sum_q[index];
    assign rows[2] = ~p_carry_q[index];
    assign rows[1] = index == 1 ? PTreeW'($signed(
        {p_source[index], {PShift{1'b0}}}
    )) : PTreeW'({p_source[index], {PShift{1'b0}}});
    assign rows[0] = PRound;

    bhr_rls_csa #(
        .ROWS (4),
        .WIDTH(PTreeW)
    ) u_negate (
        .rows_i (rows),
        .sum_o  (p_first_sum[index]),
        .carry_o(p_first_carry[index])
    );

    bhr_rls_add #(
        .WIDTH   (PTreeW),
        .SEGMENTS(3),
        .DROP    (PShift)
    ) u_first_add (
        .clk_i(clk_i),
        .a_i  (p_first_sum[index]),
        .b_i  (p_first_carry[index]),
        .sum_o(p_first[index])
    );
  end

  always_ff @(posedge clk_i) begin
    p_sum_q   <= p_sum_d;
    p_carry_q <= p_carry_d;
  end

  // P second step: A' = (A1 (2^K + 1) + 2^(K-1)) >>> K
  for (genvar index = 0; index < 3; index++) begin : g_p_next
    logic [2:0][PNextTreeW-1:0] rows;

    assign rows[2] = PNextTreeW'($signed(p_first[index])) << k_p_first;
    assign rows[1] = PNextTreeW'($signed(p_first[index]));
    assign rows[0] = PNextTreeW'(1) << (k_p_first - 1'b1);

    bhr_rls_csa #(
        .ROWS (3),
        .WIDTH(PNextTreeW)
    ) u_tree (
        .rows_i (rows),
        .sum_o  (p_next_sum[index]),
        .carry_o(p_next_carry[index])
    );

    bhr_rls_add #(
        .WIDTH   (PNextTreeW),
        .SEGMENTS(2),
        .DROP    (FORGET_K_MIN)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (p_next_sum[index]),
        .b_i  (p_next_carry[index]),
        .sum_o(p_next_raw[index])
    );

    assign p_next[index] = $signed(p_next_raw[index]) >>> (k_p_next - FORGET_K_W'(FORGET_K_MIN));
  end

  // Compare A' and C' with the P limit in halves, and B' with the 32-bit range
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < 2; index++) begin
      limit_check_q[index].negative <= p_next[2*index][PNextW-1];
      limit_check_q[index].above <= |p_next[2*index][PNextW-1:RLS_P_W];
      limit_check_q[index].high_greater <=
          p_next[2*index][RLS_P_W-1:HalfP] > p_limit_next[RLS_P_W-1:HalfP];
      limit_check_q[index].high_equal <=
          p_next[2*index][RLS_P_W-1:HalfP] == p_limit_next[RLS_P_W-1:HalfP];
      limit_check_q[index].low_greater <= p_next[2*index][HalfP-1:0] > p_limit_next[HalfP-1:0];
    end
    for (int unsigned index = 0; index < 3; index++) begin
      p_value_q[index] <= p_next[index][RLS_P_W-1:0];
    end
    cross_bad_q <= !(&p_next[1][PNextW-1:RLS_P_W-1] || !(|p_next[1][PNextW-1:RLS_P_W-1]));
  end

  // Decide divergence and build the entry to write
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      p_negative[index] = limit_check_q[index].negative;
      p_over_limit[index] = !limit_check_q[index].negative && (limit_check_q[index].above ||
          limit_check_q[index].high_greater ||
          limit_check_q[index].high_equal && limit_check_q[index].low_greater);
    end
    p_bad = cross_bad_q || |p_negative || |p_over_limit;
    diverge_d = quad_negative_out || |tap_bad_out || var_bad_out || p_bad;

    state_d.t1 = tap_out[0];
    state_d.t2 = tap_out[1];
    state_d.m0 = mean_out[0];
    state_d.m1 = mean_out[1];
    state_d.m2 = mean_out[2];
    state_d.s2 = var_out;
    state_d.p11 = p_value_q[0];
    state_d.p12 = p_value_q[1];
    state_d.p22 = p_value_q[2];
    if (diverge_d) begin
      state_d.t1  = kept_out.t1;
      state_d.t2  = kept_out.t2;
      state_d.m0  = kept_out.m0;
      state_d.m1  = kept_out.m1;
      state_d.m2  = kept_out.m2;
      state_d.s2  = kept_out.s2;
      state_d.p11 = delta_out;
      state_d.p12 = '0;
      state_d.p22 = delta_out;
    end
  end

  always_ff @(posedge clk_i) begin
    state_out_q   <= state_d;
    diverge_out_q <= diverge_d;
    side_out_q    <= side_out;
  end

  // Pad to the write-back cycle
  bhr_rls_delay #(
      .WIDTH(RLS_STATE_W + 1 + SIDE_W),
      .DEPTH(Latency - OutStage)
  ) u_pad (
      .clk_i (clk_i),
      .data_i({state_out_q, diverge_out_q, side_out_q}),
      .data_o({state_out, diverge_o, side_o})
  );

  assign valid_o = valid_q[Latency-1];
  assign state_o = state_out;

  // Check the stage plan and the formats
  `BHR_ASSERT_INIT(StagePlan_A, OutStage < Latency && PCompareStage == OutStage - 1)
  `BHR_ASSERT_INIT(QuadFraction_A, RLS_S_FRAC == RLS_X_FRAC + RLS_PI_FRAC)
  `BHR_ASSERT_INIT(VarFraction_A, VAR_FRAC == 2 * RLS_X_FRAC)
  `BHR_ASSERT_INIT(RecipWidth_A, CONV_RECIP_W == RM_W)

  // Check the handshake and the controls
  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(Latency_A, valid_i |-> ##(Latency) valid_o)
  `BHR_ASSERT(NoExtraValid_A, !valid_i |-> ##(Latency) !valid_o)
  `BHR_ASSERT(
      ForgetRange_A,
      valid_i |-> forget_k_i >= FORGET_K_W'(FORGET_K_MIN) && forget_k_i <= FORGET_K_W'(FORGET_K_MAX))
  `BHR_ASSERT_KNOWN(OutputKnown_A, valid_o ? {state_o, diverge_o} : '0)

  // Check the fields of a written entry against their ranges
  for (genvar index = 0; index < 2; index++) begin : g_tap_check
    `BHR_ASSERT(TapFits_A,
                valid_q[TapSumStage-1] && !tap_bad_d[index] |-> $signed(
                    tap_raw[index]
                ) > -(2 ** RLS_TAP_FRAC) && $signed(
                    tap_raw[index]
                ) < 2 ** RLS_TAP_FRAC)
  end
  `BHR_ASSERT(VarFits_A, valid_q[VarSumStage-1] && var_shifted >= 2 ** VAR_W |-> ##2 var_high_q)
  `BHR_ASSERT(PFits_A, valid_q[PNextStage-1] && ($signed(p_next[0]) < 0 || $signed(p_next[0])
                       >= 2 ** RLS_P_W || $signed(p_next[2]) < 0 || $signed(p_next[2])
                       >= 2 ** RLS_P_W || $signed(p_next[1]) < -(2 ** (RLS_P_W - 1)) || $signed
                       (p_next[1]) >= 2 ** (RLS_P_W - 1)) |=> p_bad)
  `BHR_ASSERT(DivergeWrite_A,
              valid_o && diverge_o |-> state_o.p12 == '0 && state_o.p11 == state_o.p22)

  // Cover every cause of divergence and every saturation
  `BHR_COVER(QuadNegative_C, valid_q[RecipStage-1] && quad_negative_recip)
  `BHR_COVER(Tap1Bad_C, valid_q[TapSumStage-1] && tap_bad_d[0])
  `BHR_COVER(Tap2Bad_C, valid_q[TapSumStage-1] && tap_bad_d[1])
  `BHR_COVER(VarLow_C, valid_q[VarCheckStage-2] && var_low_q)
  `BHR_COVER(VarHigh_C, valid_q[VarCheckStage-2] && var_high_q)
  `BHR_COVER(P11Negative_C, valid_q[PCompareStage-1] && p_negative[0])
  `BHR_COVER(P11OverLimit_C, valid_q[PCompareStage-1] && p_over_limit[0])
  `BHR_COVER(P22Negative_C, valid_q[PCompareStage-1] && p_negative[1])
  `BHR_COVER(P22OverLimit_C, valid_q[PCompareStage-1] && p_over_limit[1])
  `BHR_COVER(P12Range_C, valid_q[PCompareStage-1] && cross_bad_q)
  `BHR_COVER(Pi1Saturated_C, valid_q[ErrorStage-1] && pi_saturated[0])
  `BHR_COVER(Pi2Saturated_C, valid_q[ErrorStage-1] && pi_saturated[1])
  `BHR_COVER(Gain1Saturated_C, valid_q[GainStage-2] && gain_saturated[0])
  `BHR_COVER(Gain2Saturated_C, valid_q[GainStage-2] && gain_saturated[1])
  `BHR_COVER(MeanSaturated_C, valid_q[MeanStage-2] && |mean_saturated)

endmodule
