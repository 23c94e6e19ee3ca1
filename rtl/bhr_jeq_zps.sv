// Equalizer zero-phase start

`include "bhr_assert.svh"

module bhr_jeq_zps
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni, // verilator lint_off SYNCASYNCNET // also read by the assertions

    input logic                      start_i,
    input logic       [  SLOT_W-1:0] slot_i,
    input jeq_ideal_t [         1:0] target_i,
    input logic       [PERIOD_W-1:0] period_i,

    input jeq_hdr_t     fir_hdr_i,
    input jeq_y_lanes_t fir_y_i,

    output logic                 jump_valid_o,
    output logic [ADVANCE_W-1:0] jump_o
);

  // The sums of four groups stay below 2^16 in magnitude and the rotation grows them by less
  // than 2.33, so 20 bits hold every value of the 32-bit arithmetic.
  localparam int unsigned VectorWidth = 20;
  localparam int unsigned StepsPerStage = 2;
  localparam int unsigned Stages = CORDIC_STEPS / StepsPerStage;
  localparam int unsigned SumWidth = YPD_W + 3;
  localparam int unsigned PhaseShift = ANGLE_W - 2 - PHASE_W;
  localparam int unsigned DiffWidth = ANGLE_W + 1;
  localparam logic [GROUP_W-1:0] FirstGroup = GROUP_W'(ZPS_FIRST);
  localparam logic [GROUP_W-1:0] LastGroup = GROUP_W'(ZPS_FIRST + ZPS_GROUPS - 1);

  typedef logic signed [VectorWidth-1:0] vector_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [YPD_W-1:0] ypd_t;

  typedef struct packed {
    logic valid;
    logic measured;
    logic [SLOT_W-1:0] slot;
    vector_t x;
    vector_t y;
    angle_t z;
  } rotor_t;

  `BHR_ASSERT_INIT(StepsWhole_A, Stages * StepsPerStage == CORDIC_STEPS)
  `BHR_ASSERT_INIT(SumFits_A, SumWidth < VectorWidth - 1)

  function automatic ypd_t reduce(jeq_y_t y);
    return ypd_t'(y >>> (Y_W - YPD_W));
  endfunction

  // Fold a vector into the first quadrant
  function automatic rotor_t fold(logic measured, logic [SLOT_W-1:0] slot, vector_t vx,
                                  vector_t vy);
    rotor_t rotor;
    rotor.valid = 1'b1;
    rotor.measured = measured;
    rotor.slot = slot;
    rotor.z = '0;
    if (vx > 0 && vy >= 0) begin
      rotor.x = vx;
      rotor.y = vy;
    end else if (vx <= 0 && vy > 0) begin
      rotor.x = vy;
      rotor.y = -vx;
    end else if (vx < 0 && vy <= 0) begin
      rotor.x = -vx;
      rotor.y = -vy;
    end else if (vx >= 0 && vy < 0) begin
      rotor.x = -vy;
      rotor.y = vx;
    end else begin
      rotor.x = '0;
      rotor.y = '0;
    end
    return rotor;
  endfunction

  // One vectoring step
  function automatic rotor_t rotate(rotor_t rotor, int unsigned step);
    rotor_t next;
    next = rotor;
    if (rotor.y > 0) begin
      next.x = rotor.x + (rotor.y >>> step);
      next.y = rotor.y - (rotor.x >>> step);
      next.z = rotor.z + angle_t'(CORDIC_ANGLE[step]);
    end else begin
      next.x = rotor.x - (rotor.y >>> step);
      next.y = rotor.y + (rotor.x >>> step);
      next.z = rotor.z - angle_t'(CORDIC_ANGLE[step]);
    end
    return next;
  endfunction

  // Sum the preamble vector of groups 4 to 7
  logic take;
  logic signed [SumWidth-1:0] sum_x_q, sum_y_q, sum_x, sum_y;

  assign take = fir_hdr_i.valid && !fir_hdr_i.last && fir_hdr_i.slot == slot_i &&
      fir_hdr_i.index >= FirstGroup && fir_hdr_i.index <= LastGroup;
  assign sum_x = sum_x_q + SumWidth'(reduce(fir_y_i[0])) - SumWidth'(reduce(fir_y_i[2]));
  assign sum_y = sum_y_q + SumWidth'(reduce(fir_y_i[1])) - SumWidth'(reduce(fir_y_i[3]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_x_q <= '0;
      sum_y_q <= '0;
    end else if (start_i) begin
      sum_x_q <= '0;
      sum_y_q <= '0;
    end else if (take) begin
      sum_x_q <= sum_x;
      sum_y_q <= sum_y;
    end
  end

  // Fold the target's vector at the start and the measured one after group 7
  logic launch_measured;
  vector_t target_x, target_y;
  rotor_t [  Stages:0] rotor_q;
  rotor_t [Stages-1:0] rotor_d;

  assign launch_measured = take && fir_hdr_i.index == LastGroup && !start_i;
  assign target_x = VectorWidth'(target_i[0]);
  assign target_y = VectorWidth'(target_i[1]);

  always_comb begin
    for (int stage = 0; stage < Stages; stage++) begin
      rotor_d[stage] = rotor_q[stage];
      for (int step = 0; step < StepsPerStage; step++) begin
        rotor_d[stage] = rotate(rotor_d[stage], stage * StepsPerStage + step);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotor_q <= '0;
    end else begin
      if (start_i) begin
        rotor_q[0] <= fold(1'b0, slot_i, target_x, target_y);
      end else if (launch_measured) begin
        rotor_q[0] <= fold(1'b1, slot_i, VectorWidth'(sum_x), VectorWidth'(sum_y));
      end else begin
        rotor_q[0] <= '0;
      end
      for (int stage = 0; stage < Stages; stage++) begin
        rotor_q[stage+1] <= rotor_d[stage];
      end
    end
  end

  // Turn the two angles into the jump
  rotor_t done;
  logic own;
  angle_t target_angle_q;
  logic target_ready_q;
  logic [PHASE_W-1:0] phase;
  logic signed [DiffWidth-1:0] difference;
  logic [PHASE_W+PERIOD_W-1:0] jump_product;
  logic [ADVANCE_W-1:0] jump_q;
  logic jump_valid_q;

  assign done = rotor_q[Stages];
  assign own = done.valid && done.slot == slot_i && !start_i;
  assign difference = DiffWidth'(done.z) - DiffWidth'(target_angle_q) + DiffWidth'(32);
  assign phase = PHASE_W'(difference >>> PhaseShift);
  assign jump_product = phase * period_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_angle_q <= '0;
      target_ready_q <= 1'b0;
      jump_q <= '0;
      jump_valid_q <= 1'b0;
    end else if (start_i) begin
      target_ready_q <= 1'b0;
      jump_valid_q   <= 1'b0;
    end else begin
      if (own && !done.measured) begin
        target_angle_q <= done.z;
        target_ready_q <= 1'b1;
      end
      if (own && done.measured) begin
        jump_q <= ADVANCE_W'(jump_product >> PHASE_W);
        jump_valid_q <= 1'b1;
      end
    end
  end

  assign jump_valid_o = jump_valid_q;
  assign jump_o = jump_q;

  // Ignore the rotated vector and the mode of the group
  logic unused_fields;
  assign unused_fields = ^{done.x, done.y, fir_hdr_i.acq};

  // Check the order of the two angles
  `BHR_ASSERT_KNOWN(StartKnown_A, start_i)
  `BHR_ASSERT_KNOWN(FirValidKnown_A, fir_hdr_i.valid)
  `BHR_ASSERT(TargetFirst_A, own && done.measured |-> target_ready_q)
  `BHR_ASSERT(OneMeasure_A, own && done.measured |-> !jump_valid_q)
  `BHR_ASSERT(GroupsInOrder_A,
              take |-> fir_hdr_i.index != FirstGroup || sum_x_q == '0 && sum_y_q == '0)
  for (genvar stage = 0; stage <= Stages; stage++) begin : gen_rotor_check
    `BHR_ASSERT(RotorFits_A,
                rotor_q[stage].valid |-> rotor_q[stage].x >= 0 &&
                rotor_q[stage].x < vector_t'(1 << (VectorWidth - 2)))
  end
  `BHR_COVER(Jump_C, jump_valid_q && jump_q != '0)

endmodule
