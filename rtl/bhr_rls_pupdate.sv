// RLS P update and limits

`include "bhr_assert.svh"

module bhr_rls_pupdate
  import bhr_pkg::*;
#(
    parameter int unsigned LATENCY = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                      valid_i,
    input logic signed [           1:0][RLS_P_W-1:0] gain_i,
    input logic signed [           1:0][RLS_P_W-1:0] pi_i,
    input logic        [           2:0][RLS_P_W-1:0] p_i,
    input logic        [FORGET_K_W-1:0]              k_i,
    input logic        [   RLS_P_W-1:0]              p_limit_i,

    output logic [2:0][RLS_P_W-1:0] p_o,
    output logic                    bad_o
);

  // Stages, counted in registers after the inputs
  localparam int unsigned TreeStage = 1;
  localparam int unsigned FirstStage = 4;
  localparam int unsigned NextStage = 6;
  localparam int unsigned CompareStage = 7;

  localparam int unsigned PShift = RLS_GAIN_FRAC + RLS_PI_FRAC - RLS_P_FRAC;

  localparam int unsigned TreeW = 2 * RLS_P_W;
  localparam int unsigned FirstW = TreeW - PShift;
  localparam int unsigned NextW = FirstW + 1;
  localparam int unsigned NextOffset = 8;
  localparam int unsigned HalfP = RLS_P_W / 2;
  localparam int unsigned Rows = RLS_P_W + 1;

  // Ranges of the kept fields
  localparam longint FieldTop = 64'sd1 << RLS_P_W;
  localparam longint CrossTop = 64'sd1 << (RLS_P_W - 1);

  // Rounding of A1 = A - ((g1 pi1 + 2^23) >>> 24), with the product negated as ~sum + ~carry + 2
  localparam logic [TreeW-1:0] FirstRound = TreeW'(2 ** (PShift - 1) + 1);

  // Checks of A' or C' against the P limit
  typedef struct packed {
    logic negative;
    logic above;
    logic high_greater;
    logic high_equal;
    logic low_greater;
  } limit_check_t;

  logic [CompareStage-1:0] valid_q;

  logic signed [2:0][RLS_P_W-1:0] gain;
  logic signed [2:0][RLS_P_W-1:0] pi;
  logic [2:0][RLS_P_W-1:0] p_tree;
  logic [FORGET_K_W-1:0] k_early;
  logic [FORGET_K_W-1:0] k_first;
  logic [FORGET_K_MAX:FORGET_K_MIN] k_select_q;
  logic [RLS_P_W-1:0] p_limit_next;

  logic [2:0][Rows-1:0][TreeW-1:0] rows;
  logic [2:0][TreeW-1:0] sum_d;
  logic [2:0][TreeW-1:0] carry_d;
  logic [2:0][TreeW-1:0] sum_q;
  logic [2:0][TreeW-1:0] carry_q;
  logic [2:0][TreeW-1:0] first_sum;
  logic [2:0][TreeW-1:0] first_carry;
  logic [2:0][TreeW-1:PShift] first;
  logic [2:0][NextW+NextOffset-1:0] next_sum;
  logic [2:0][NextW+NextOffset-1:0] next_carry;
  logic signed [2:0][NextW-1:0] next;

  limit_check_t [1:0] limit_check_q;
  logic cross_bad_q;
  logic [2:0][RLS_P_W-1:0] p_q;
  logic [1:0] negative;
  logic [1:0] over_limit;

  // Move valid along for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CompareStage-2:0], valid_i};
    end
  end

  bhr_rls_delay #(
      .WIDTH(3 * RLS_P_W),
      .DEPTH(TreeStage)
  ) u_p_tree (
      .clk_i (clk_i),
      .data_i(p_i),
      .data_o(p_tree)
  );

  bhr_rls_delay #(
      .WIDTH(FORGET_K_W),
      .DEPTH(FirstStage - 1)
  ) u_k_early (
      .clk_i (clk_i),
      .data_i(k_i),
      .data_o(k_early)
  );

  // Decode K a stage early, so that the shift and the rounding bit are selected by registers
  always_ff @(posedge clk_i) begin
    k_first <= k_early;
    for (int unsigned shift = FORGET_K_MIN; shift <= FORGET_K_MAX; shift++) begin
      k_select_q[shift] <= k_early == FORGET_K_W'(shift);
    end
  end

  bhr_rls_delay #(
      .WIDTH(RLS_P_W),
      .DEPTH(NextStage)
  ) u_p_limit (
      .clk_i (clk_i),
      .data_i(p_limit_i),
      .data_o(p_limit_next)
  );

  // First step: A1 = (A 2^24 - g1 pi1 + 2^23 - 1) >>> 24, B1 from g1 pi2 and C1 from g2 pi2
  assign gain = {gain_i[1], gain_i[0], gain_i[0]};
  assign pi   = {pi_i[1], pi_i[1], pi_i[0]};

  for (genvar index = 0; index < 3; index++) begin : g_first
    logic [3:0][TreeW-1:0] negated;

    bhr_rls_pp #(
        .A_W     (RLS_P_W),
        .A_SIGNED(1'b1),
        .B_W     (RLS_P_W),
        .B_SIGNED(1'b1),
        .WIDTH   (TreeW)
    ) u_pp (
        .a_i   (gain[index]),
        .b_i   (pi[index]),
        .rows_o(rows[index])
    );

    bhr_rls_csa #(
        .ROWS (Rows),
        .WIDTH(TreeW)
    ) u_tree (
        .rows_i (rows[index]),
        .sum_o  (sum_d[index]),
        .carry_o(carry_d[index])
    );

    // Negate the product in carry-save form and add the source field
    assign negated[3] = ~sum_q[index];
    assign negated[2] = ~carry_q[index];
    assign negated[1] = index == 1 ? TreeW'($signed(
        {p_tree[index], {PShift{1'b0}}}
    )) : TreeW'({p_tree[index], {PShift{1'b0}}});
    assign negated[0] = FirstRound;

    bhr_rls_csa #(
        .ROWS (4),
        .WIDTH(TreeW)
    ) u_negate (
        .rows_i (negated),
        .sum_o  (first_sum[index]),
        .carry_o(first_carry[index])
    );

    bhr_rls_add #(
        .WIDTH   (TreeW),
        .SEGMENTS(FirstStage - TreeStage),
        .DROP    (PShift)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (first_sum[index]),
        .b_i  (first_carry[index]),
        .sum_o(first[index])
    );
  end

  always_ff @(posedge clk_i) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  // Second step: A' = (A1 (2^K + 1) + 2^(K-1)) >>> K, taken as A1 + (A1 >>> K) + A1[K-1]
  // The rounding term is the bit of A1 below the point, so the sum has no fraction bits, its add
  // is short and no shift by K follows it. The rows are placed NextOffset zero bits up, so that
  // the first add segment, which starts after the one-hot select, is the shorter one.
  for (genvar index = 0; index < 3; index++) begin : g_next
    logic [2:0][NextW+NextOffset-1:0] next_rows;
    logic [NextW-1:0] shifted;
    logic round;

    // Shift A1 down by the one-hot K and pick its rounding bit
    always_comb begin
      shifted = '0;
      round   = 1'b0;
      for (int unsigned shift = FORGET_K_MIN; shift <= FORGET_K_MAX; shift++) begin
        shifted |= {NextW{k_select_q[shift]}} & NextW'($signed(first[index]) >>> shift);
        round |= k_select_q[shift] & first[index][PShift+shift-1];
      end
    end

    assign next_rows[2] = {NextW'($signed(first[index])), NextOffset'(0)};
    assign next_rows[1] = {shifted, NextOffset'(0)};
    assign next_rows[0] = {NextW'(round), NextOffset'(0)};

    bhr_rls_csa #(
        .ROWS (3),
        .WIDTH(NextW + NextOffset)
    ) u_tree (
        .rows_i (next_rows),
        .sum_o  (next_sum[index]),
        .carry_o(next_carry[index])
    );

    bhr_rls_add #(
        .WIDTH   (NextW + NextOffset),
        .SEGMENTS(NextStage - FirstStage),
        .DROP    (NextOffset)
    ) u_add (
        .clk_i(clk_i),
        .a_i  (next_sum[index]),
        .b_i  (next_carry[index]),
        .sum_o(next[index])
    );

    `BHR_ASSERT(ShiftRow_A,
                valid_q[FirstStage-1] |-> shifted == NextW'($signed(first[index]) >>> k_first))
    `BHR_ASSERT(Round_A, valid_q[FirstStage-1] |-> round == first[index][PShift+32'(k_first)-1])

`ifndef SYNTHESIS
    longint expected_q[NextStage-FirstStage];

    // Form the plain step for the check
    always_ff @(posedge clk_i) begin
      expected_q[0] <= (longint'($signed(
          first[index]
      )) * ((64'sd1 << k_first) + 1) + (64'sd1 << (k_first - 1'b1))) >>> k_first;
      for (int unsigned stage = 1; stage < NextStage - FirstStage; stage++) begin
        expected_q[stage] <= expected_q[stage-1];
      end
    end
`endif

    `BHR_ASSERT(Step_A,
                valid_q[NextStage-1] |-> longint'($signed(
                    next[index]
                )) == expected_q[NextStage-FirstStage-1])
  end

  // Compare A' and C' with the P limit in halves, and B' with the 32-bit range
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < 2; index++) begin
      limit_check_q[index].negative <= next[2*index][NextW-1];
      limit_check_q[index].above <= |next[2*index][NextW-1:RLS_P_W];
      limit_check_q[index].high_greater <=
          next[2*index][RLS_P_W-1:HalfP] > p_limit_next[RLS_P_W-1:HalfP];
      limit_check_q[index].high_equal <=
          next[2*index][RLS_P_W-1:HalfP] == p_limit_next[RLS_P_W-1:HalfP];
      limit_check_q[index].low_greater <= next[2*index][HalfP-1:0] > p_limit_next[HalfP-1:0];
    end
    for (int unsigned index = 0; index < 3; index++) begin
      p_q[index] <= next[index][RLS_P_W-1:0];
    end
    cross_bad_q <= !(&next[1][NextW-1:RLS_P_W-1] || !(|next[1][NextW-1:RLS_P_W-1]));
  end

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      negative[index] = limit_check_q[index].negative;
      over_limit[index] = !limit_check_q[index].negative && (limit_check_q[index].above ||
          limit_check_q[index].high_greater ||
          limit_check_q[index].high_equal && limit_check_q[index].low_greater);
    end
  end

  assign p_o   = p_q;
  assign bad_o = cross_bad_q || |negative || |over_limit;

  `BHR_ASSERT_INIT(Latency_A, LATENCY == CompareStage)
  `BHR_ASSERT_INIT(NextWidth_A, NextW > RLS_P_W)
  `BHR_ASSERT(KSelect_A, valid_q[FirstStage-1] |-> $onehot(k_select_q))

  // Check that a kept P field fits, against the plain comparisons
  `BHR_ASSERT(Fits_A, valid_q[NextStage-1] && (longint'($signed(next[0])) < 0 || longint'($signed
                      (next[0])) >= FieldTop || longint'($signed(next[2])) < 0 || longint'($signed
                      (next[2])) >= FieldTop || longint'($signed(next[1])
                      ) < -CrossTop || longint'($signed(next[1])) >= CrossTop) |=> bad_o)

  // Cover every cause of divergence in P
  `BHR_COVER(P11Negative_C, valid_q[CompareStage-1] && negative[0])
  `BHR_COVER(P11OverLimit_C, valid_q[CompareStage-1] && over_limit[0])
  `BHR_COVER(P22Negative_C, valid_q[CompareStage-1] && negative[1])
  `BHR_COVER(P22OverLimit_C, valid_q[CompareStage-1] && over_limit[1])
  `BHR_COVER(P12Range_C, valid_q[CompareStage-1] && cross_bad_q)

endmodule
