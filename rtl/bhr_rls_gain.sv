// RLS gain pipeline

`include "bhr_assert.svh"

module bhr_rls_gain
  import bhr_pkg::*;
  import bhr_conv_pkg::*;
#(
    parameter int unsigned X_W = 15,
    parameter int unsigned LATENCY = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                      valid_i,
    input logic signed [           2:1][    X_W-1:0] x_i,
    input logic        [           2:0][RLS_P_W-1:0] p_i,
    input logic        [FORGET_K_W-1:0]              k_i,

    output logic signed [1:0][RLS_P_W-1:0] pi_o,
    output logic signed [1:0][RLS_P_W-1:0] gain_o,
    output logic                           quad_negative_o
);

  // Stages, counted in registers after the inputs
  localparam int unsigned PiStage = 4;
  localparam int unsigned QuadStage = 7;
  localparam int unsigned RecipStage = 10;
  localparam int unsigned GainStage = 14;

  localparam int unsigned PiShift = RLS_P_FRAC + RLS_X_FRAC - RLS_PI_FRAC;

  localparam int unsigned PiTreeW = RLS_P_W + X_W;
  localparam int unsigned QuadTreeW = RLS_P_W + X_W;
  localparam int unsigned QuadDrop = RLS_S_FRAC - FORGET_K_MAX + FORGET_K_MIN;
  localparam int unsigned QuadKeptW = QuadTreeW - QuadDrop;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ShiftMin = 5;
  localparam int unsigned ShiftCount = 2 ** ShiftW;
  localparam int unsigned GainTreeW = RLS_P_W + CONV_RECIP_W;
  localparam int unsigned GainRawW = GainTreeW - ShiftMin;

  localparam int unsigned PiRows = 2 * (X_W + 1) + 1;
  localparam int unsigned QuadRows = 2 * (X_W + 1);
  localparam int unsigned GainRows = CONV_RECIP_W + 2;

  localparam logic [PiTreeW-1:0] PiRound = PiTreeW'(2 ** (PiShift - 1));

  localparam logic [RLS_P_W-1:0] PMax = {1'b0, {(RLS_P_W - 1) {1'b1}}};
  localparam logic [RLS_P_W-1:0] PMin = {1'b1, {(RLS_P_W - 1) {1'b0}}};

  logic [GainStage-2:0] valid_q;

  logic signed [2:1][X_W-1:0] x_pi;
  logic [FORGET_K_W-1:0] k_early;

  // P x
  logic [1:0][PiRows-1:0][PiTreeW-1:0] pi_rows;
  logic [1:0][PiTreeW-1:0] pi_sum_d;
  logic [1:0][PiTreeW-1:0] pi_carry_d;
  logic [1:0][PiTreeW-1:0] pi_sum_q;
  logic [1:0][PiTreeW-1:0] pi_carry_q;
  logic [1:0][PiTreeW-1:PiShift] pi_raw;
  logic signed [1:0][RLS_P_W-1:0] pi_d;
  logic signed [1:0][RLS_P_W-1:0] pi_q;
  logic signed [1:0][RLS_P_W-1:0] pi_recip;
  logic [1:0] pi_saturated;

  // Quadratic form and reciprocal
  logic [QuadRows-1:0][QuadTreeW-1:0] quad_rows;
  logic [QuadTreeW-1:0] quad_sum_d;
  logic [QuadTreeW-1:0] quad_carry_d;
  logic [QuadTreeW-1:0] quad_sum_q;
  logic [QuadTreeW-1:0] quad_carry_q;
  logic [QuadTreeW-1:QuadDrop] quad_total;
  logic quad_negative_recip;
  logic [CONV_RECIP_W-1:0] recip;
  logic [ShiftW-1:0] recip_shift;
  logic [ShiftW-1:0] shift_early;
  logic [ShiftW-1:0] gain_shift;
  logic [ShiftCount-1:0] shift_select_q;

  // Gain
  logic [GainTreeW-1:0] gain_round;
  logic [1:0][GainRows-1:0][GainTreeW-1:0] gain_rows;
  logic [1:0][GainTreeW-1:0] gain_sum_d;
  logic [1:0][GainTreeW-1:0] gain_carry_d;
  logic [1:0][GainTreeW-1:0] gain_sum_q;
  logic [1:0][GainTreeW-1:0] gain_carry_q;
  logic [1:0][GainTreeW-1:ShiftMin] gain_raw;
  logic signed [1:0][RLS_P_W-1:0] gain_d;
  logic signed [1:0][RLS_P_W-1:0] gain_q;
  logic [1:0] gain_saturated;

  // Move valid along for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[GainStage-3:0], valid_i};
    end
  end

  // P x: pi1 = A x1 + B x2 and pi2 = B x1 + C x2, both plus 2^11
  for (genvar index = 0; index < 2; index++) begin : g_pi
    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(index == 1),
        .B_W     (X_W),
        .B_SIGNED(1'b1),
        .WIDTH   (PiTreeW)
    ) u_pp1 (
        .a_i   (p_i[index]),
        .b_i   (x_i[1]),
        .rows_o(pi_rows[index][PiRows-1-:X_W+1])
    );

    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(index == 0),
        .B_W     (X_W),
        .B_SIGNED(1'b1),
        .WIDTH   (PiTreeW)
    ) u_pp2 (
        .a_i   (p_i[index+1]),
        .b_i   (x_i[2]),
        .rows_o(pi_rows[index][PiRows-1-(X_W+1)-:X_W+1])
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

  always_ff @(posedge clk_i) begin
    pi_sum_q   <= pi_sum_d;
    pi_carry_q <= pi_carry_d;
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
      .WIDTH(2 * X_W),
      .DEPTH(PiStage)
  ) u_x_pi (
      .clk_i (clk_i),
      .data_i(x_i),
      .data_o(x_pi)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(QuadStage - 1)
  ) u_k_early (
      .clk_i (clk_i),
      .data_i(k_i),
      .data_o(k_early)
  );

  // Quadratic form s = x1 pi1 + x2 pi2
  bhr_rls_pp #(
      .A_W     (RLS_P_W),
      .A_SIGNED(1'b1),
      .B_W     (X_W),
      .B_SIGNED(1'b1),
      .WIDTH   (QuadTreeW)
  ) u_quad_pp1 (
      .a_i   (pi_q[0]),
      .b_i   (x_pi[1]),
      .rows_o(quad_rows[QuadRows-1-:X_W+1])
  );

  bhr_rls_pp #(
      .A_W     (RLS_P_W),
      .A_SIGNED(1'b1),
      .B_W     (X_W),
      .B_SIGNED(1'b1),
      .WIDTH   (QuadTreeW)
  ) u_quad_pp2 (
      .a_i   (pi_q[1]),
      .b_i   (x_pi[2]),
      .rows_o(quad_rows[X_W:0])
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
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .check_i  (valid_q[QuadStage-1] && !quad_total[QuadTreeW-1]),
      .s_i      (quad_total),
      .k_early_i(k_early),
      .recip_o  (recip),
      .shift_o  (recip_shift)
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
      .DEPTH(GainStage - RecipStage)
  ) u_quad_negative_gain (
      .clk_i (clk_i),
      .data_i(quad_negative_recip),
      .data_o(quad_negative_o)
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
  assign gain_round = GainTreeW'(1) << (recip_shift - 1'b1);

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

  always_ff @(posedge clk_i) begin
    gain_sum_q   <= gain_sum_d;
    gain_carry_q <= gain_carry_d;
  end

  bhr_rls_delay #(
      .WIDTH(ShiftW),
      .DEPTH(GainStage - 2 - RecipStage)
  ) u_shift_early (
      .clk_i (clk_i),
      .data_i(recip_shift),
      .data_o(shift_early)
  );

  // Decode h a stage early, so that the shift and the saturation are selected by registers
  // Every value of h is decoded, so that the gains equal the plain shift by h - 5 (modulo 32) even
  // in the cycles of an update with s < 0, whose h lies outside 5 to 24.
  always_ff @(posedge clk_i) begin
    gain_shift <= shift_early;
    for (int unsigned shift = 0; shift < ShiftCount; shift++) begin
      shift_select_q[shift] <= shift_early == ShiftW'(shift);
    end
  end

  // Shift and saturate each gain for every h, and keep the one that h selects
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      gain_d[index] = '0;
      gain_saturated[index] = 1'b0;
      for (int unsigned shift = 0; shift < ShiftCount; shift++) begin
        logic [GainRawW-1:0] shifted;
        logic saturated;

        shifted   = $signed(gain_raw[index]) >>> ShiftW'(shift - ShiftMin);
        saturated = !(&shifted[GainRawW-1:RLS_P_W-1]) && |shifted[GainRawW-1:RLS_P_W-1];
        gain_d[index] |= {RLS_P_W{shift_select_q[shift]}} &
            (!saturated ? shifted[RLS_P_W-1:0] : shifted[GainRawW-1] ? PMin : PMax);
        gain_saturated[index] |= shift_select_q[shift] & saturated;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    gain_q <= gain_d;
  end

  bhr_rls_delay #(
      .WIDTH(2 * RLS_P_W),
      .DEPTH(GainStage - RecipStage)
  ) u_pi_gain (
      .clk_i (clk_i),
      .data_i(pi_recip),
      .data_o(pi_o)
  );

  assign gain_o = gain_q;

  `BHR_ASSERT_INIT(Latency_A, LATENCY == GainStage)
  `BHR_ASSERT_INIT(QuadFraction_A, RLS_S_FRAC == RLS_X_FRAC + RLS_PI_FRAC)

`ifndef SYNTHESIS
  logic signed [1:0][RLS_P_W-1:0] plain_gain;

  // Form the gains by the plain shift and saturation for the check
  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      logic signed [GainRawW-1:0] shifted;

      shifted = $signed(gain_raw[index]) >>> (gain_shift - ShiftW'(ShiftMin));
      if (&shifted[GainRawW-1:RLS_P_W-1] || !(|shifted[GainRawW-1:RLS_P_W-1])) begin
        plain_gain[index] = shifted[RLS_P_W-1:0];
      end else if (shifted[GainRawW-1]) begin
        plain_gain[index] = PMin;
      end else begin
        plain_gain[index] = PMax;
      end
    end
  end
`endif

  // Check the one-hot h and the selected gains against the plain shift
  `BHR_ASSERT(ShiftSelect_A, valid_q[GainStage-2] |-> $onehot(shift_select_q))
  `BHR_ASSERT(GainShift_A, valid_q[GainStage-2] |-> gain_d == plain_gain)

  // Cover s < 0 and every saturation
  `BHR_COVER(QuadNegative_C, valid_q[RecipStage-1] && quad_negative_recip)
  `BHR_COVER(Pi1Saturated_C, valid_q[PiStage-2] && pi_saturated[0])
  `BHR_COVER(Pi2Saturated_C, valid_q[PiStage-2] && pi_saturated[1])
  `BHR_COVER(Gain1Saturated_C, valid_q[GainStage-2] && gain_saturated[0])
  `BHR_COVER(Gain2Saturated_C, valid_q[GainStage-2] && gain_saturated[1])

endmodule
