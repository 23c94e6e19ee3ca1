// Detection lane

`include "bhr_assert.svh"

module bhr_lane
  import bhr_pkg::*;
(
    input logic clk_i,
    // The assertion macros sample the reset in disable iff, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                    slot_start_i,
    input bhr_slot_t               slot_i,
    input bhr_rec_t  [NSTREAM-1:0] rec_i,
    input bhr_snap_t               snap_i      [2],

    output logic                     win_valid_o,
    output bhr_win_t                 win_o,
    output logic                     llr_valid_o,
    output logic     [WIN_IDX_W-1:0] llr_idx_o,
    output bhr_llr_t                 llr_o
);

  localparam logic [WIN_IDX_W-1:0] LastStep = WIN_IDX_W'(WIN_BITS - 1);

  typedef logic [NSTATE-1:0][METRIC_W-1:0] metric_vec_t;

  // Step control
  logic [SO_W-1:0] so[2];
  bhr_rec_t [NSTREAM-1:0] bmu_rec;
  logic [NSTREAM-1:0] parity;
  logic [NSTREAM-1:0] start;
  logic [NSTREAM-1:0] run;
  logic [NSTREAM-1:0] load;
  logic f_chain;
  logic b_chain;

  // Branch costs and recursions
  logic [NPAT-1:0][GAMMA_W-1:0] gamma[NSTREAM];
  // Only the B stream forms LLRs, so the a-priori terms and step costs of the other three
  // streams, the entering metrics of the acquisitions and the end states of F and B are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [GAMMA_W:0] apri[NSTREAM];
  logic [NPAT-1:0][GAMMA_W-1:0] step_gamma[NSTREAM];
  metric_vec_t enter[NSTREAM];
  metric_vec_t metric[NSTREAM];
  /* verilator lint_on UNUSEDSIGNAL */
  metric_vec_t init[NSTREAM];
  logic [NSTREAM-1:0] chain;

  // Inputs of the LLR former
  metric_vec_t alpha_step;
  logic signed [GAMMA_W:0] apri_step;
  logic [SO_W-1:0] so_step;
  logic [WIN_IDX_W-1:0] idx_step;
  logic signed [SAMPLE_W-1:0] y_step;
  logic erase_step;
  logic known_step;
  logic [DIST_W-1:0] gap_step;

  // Time the slot, delay the F and B records and hold the alpha buffer
  assign so[0] = snap_i[0].ctl.so;
  assign so[1] = snap_i[1].ctl.so;

  bhr_lane_ctrl u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_start_i(slot_start_i),
      .slot_i      (slot_i),
      .so_i        (so),
      .f_rec_i     (rec_i[STR_F]),
      .b_rec_i     (rec_i[STR_B]),
      .f_rec_o     (bmu_rec[STR_F]),
      .b_rec_o     (bmu_rec[STR_B]),
      .parity_o    (parity),
      .start_o     (start),
      .run_o       (run),
      .load_o      (load),
      .f_chain_o   (f_chain),
      .b_chain_o   (b_chain),
      .alpha_i     (enter[STR_F]),
      .apri_i      (apri[STR_B]),
      .alpha_o     (alpha_step),
      .apri_o      (apri_step),
      .so_o        (so_step),
      .idx_o       (idx_step),
      .y_o         (y_step),
      .erase_o     (erase_step),
      .known_o     (known_step),
      .gap_o       (gap_step),
      .win_valid_o (win_valid_o),
      .win_o       (win_o)
  );

  assign bmu_rec[STR_FA] = rec_i[STR_FA];
  assign bmu_rec[STR_BA] = rec_i[STR_BA];

  // Chain F to FA and B to BA
  assign init[STR_FA] = '0;
  assign init[STR_BA] = '0;
  assign init[STR_F] = metric[STR_FA];
  assign init[STR_B] = metric[STR_BA];
  assign chain[STR_FA] = 1'b0;
  assign chain[STR_BA] = 1'b0;
  assign chain[STR_F] = f_chain;
  assign chain[STR_B] = b_chain;

  // Run the four streams
  for (genvar stream = 0; stream < NSTREAM; stream++) begin : g_stream
    bhr_bmu #(
        .PATTERNS(NPAT)
    ) u_bmu (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .rec_i   (bmu_rec[stream]),
        .parity_i(parity[stream]),
        .snap_i  (snap_i),
        .gamma_o (gamma[stream]),
        .apri_o  (apri[stream])
    );

    bhr_lane_acs #(
        .BACKWARD(stream == int'(STR_BA) || stream == int'(STR_B)),
        .CHAINED (stream == int'(STR_F) || stream == int'(STR_B))
    ) u_acs (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .gamma_i (gamma[stream]),
        .start_i (start[stream]),
        .run_i   (run[stream]),
        .load_i  (load[stream]),
        .chain_i (chain[stream]),
        .init_i  (init[stream]),
        .gamma_o (step_gamma[stream]),
        .enter_o (enter[stream]),
        .metric_o(metric[stream])
    );
  end

  // Form the LLRs of the B job
  bhr_lane_llr u_llr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(run[STR_B]),
      .idx_i  (idx_step),
      .alpha_i(alpha_step),
      .beta_i (enter[STR_B]),
      .gamma_i(step_gamma[STR_B]),
      .apri_i (apri_step),
      .so_i   (so_step),
      .y_i    (y_step),
      .erase_i(erase_step),
      .known_i(known_step),
      .gap_i  (gap_step),
      .valid_o(llr_valid_o),
      .idx_o  (llr_idx_o),
      .llr_o  (llr_o)
  );

  // Check the LLR stream
  `BHR_ASSERT_KNOWN(LlrValidKnown_A, llr_valid_o)

`ifndef SYNTHESIS
  logic win_full;
  logic llr_first;
  logic llr_next;

  assign win_full  = win_valid_o && !win_o.empty;
  assign llr_first = llr_valid_o && llr_idx_o == LastStep;
  assign llr_next  = llr_valid_o && llr_idx_o != LastStep;

  // Check the descriptor leads its window and the indices count down
  `BHR_ASSERT(WinLeadsLlr_A, win_full |=> llr_first)
  `BHR_ASSERT(LlrFirst_A, llr_first |-> $past(win_full))
  `BHR_ASSERT(LlrOrder_A, llr_next |-> $past(llr_valid_o) && $past(llr_idx_o) == llr_idx_o + 1'b1)
`endif

endmodule
