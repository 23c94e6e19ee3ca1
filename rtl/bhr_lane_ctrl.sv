// Lane step control and alpha buffer

`include "bhr_assert.svh"

module bhr_lane_ctrl
  import bhr_pkg::*;
(
    input logic clk_i,
    // The assertion macros sample the reset in disable iff, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                 slot_start_i,
    input bhr_slot_t            slot_i,
    input logic      [SO_W-1:0] so_i        [2],

    input  bhr_rec_t               f_rec_i,
    input  bhr_rec_t               b_rec_i,
    output bhr_rec_t               f_rec_o,
    output bhr_rec_t               b_rec_o,
    output logic     [NSTREAM-1:0] parity_o,

    output logic [NSTREAM-1:0] start_o,
    output logic [NSTREAM-1:0] run_o,
    output logic [NSTREAM-1:0] load_o,
    output logic               f_chain_o,
    output logic               b_chain_o,

    input logic        [NSTATE-1:0][METRIC_W-1:0] alpha_i,
    input logic signed [ GAMMA_W:0]               apri_i,

    output logic        [   NSTATE-1:0][METRIC_W-1:0] alpha_o,
    output logic signed [    GAMMA_W:0]               apri_o,
    output logic        [     SO_W-1:0]               so_o,
    output logic        [WIN_IDX_W-1:0]               idx_o,
    output logic signed [ SAMPLE_W-1:0]               y_o,
    output logic                                      erase_o,
    output logic                                      known_o,
    output logic        [   DIST_W-1:0]               gap_o,

    output logic     win_valid_o,
    output bhr_win_t win_o
);

  // Cycles counted from the slot start
  // F and B run CHAIN_LAG cycles behind FA and BA, on records delayed by as much.
  localparam int unsigned StepLead = REC_LAT + BMU_LAT + 1;
  localparam int unsigned WinLead = StepLead + CHAIN_LAG + LLR_LAT - 1;
  localparam int unsigned LeadW = $clog2(WinLead + 1);
  localparam int unsigned RecToStep = BMU_LAT + 1;

  localparam logic [WIN_IDX_W-1:0] LastStep = WIN_IDX_W'(WIN_BITS - 1);
  localparam logic [WIN_IDX_W-1:0] LastRead = WIN_IDX_W'(WIN_BITS - 2);
  localparam int unsigned AlphaW = NSTATE * METRIC_W;

  typedef logic [NSTATE-1:0][METRIC_W-1:0] metric_vec_t;

  // Fields of the B record that travel to the LLR
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] y;
    logic erase;
    logic known;
    logic [DIST_W-1:0] gap;
  } bit_info_t;

  // Slot and its lead-in
  bhr_slot_t slot_q;
  logic [SO_W-1:0] slot_so;
  logic [SO_W-1:0] so_q;
  logic lead_active_q;
  logic [LeadW-1:0] lead_count_q;
  logic rec_load;
  logic lag_rec_load;
  logic acq_load;
  logic step_load;
  logic win_load;

  // Record phase
  logic [NSTREAM-1:0] parity_q;
  bhr_rec_t f_rec_q;
  bhr_rec_t b_rec_q;
  bit_info_t bit_info_q[RecToStep];

  // Acquisition steps
  logic acq_active_q;
  logic [WIN_IDX_W-1:0] acq_step_q;
  logic [NSTREAM-1:0] load_q;
  logic f_from_acq_q;
  logic b_from_acq_q;

  // F and B steps
  logic step_active_q;
  logic step_first_q;
  logic [NSTREAM-1:0] start_q;
  logic [WIN_IDX_W-1:0] step_q;
  logic [NSTREAM-1:0] run_q;
  logic write_dir_q;
  logic read_dir_q;
  logic last_dir_q;

  // A-priori term of the B step
  logic signed [GAMMA_W:0] apri_q;

  // Alpha buffer
  logic alpha_we;
  logic [WIN_IDX_W-1:0] alpha_waddr;
  logic alpha_re;
  logic [WIN_IDX_W-1:0] alpha_read_bit;
  logic [WIN_IDX_W-1:0] alpha_raddr;
  metric_vec_t alpha_rdata;
  metric_vec_t alpha_last_q;

  // Window descriptor
  logic win_valid_q;
  bhr_win_t win_q;

  // Time the phases of a slot
  assign rec_load     = lead_active_q && lead_count_q == LeadW'(REC_LAT - 1);
  assign lag_rec_load = lead_active_q && lead_count_q == LeadW'(REC_LAT + CHAIN_LAG - 1);
  assign acq_load     = lead_active_q && lead_count_q == LeadW'(StepLead - 1);
  assign step_load    = lead_active_q && lead_count_q == LeadW'(StepLead + CHAIN_LAG - 1);
  assign win_load     = lead_active_q && lead_count_q == LeadW'(WinLead - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      lead_active_q <= 1'b0;
      lead_count_q  <= '0;
    end else if (slot_start_i) begin
      slot_q        <= slot_i;
      lead_active_q <= 1'b1;
      lead_count_q  <= LeadW'(1);
    end else if (lead_active_q) begin
      lead_count_q <= lead_count_q + LeadW'(1);
      if (win_load) begin
        lead_active_q <= 1'b0;
      end
    end
  end

  // Latch the output scale of the B job
  assign slot_so = so_i[slot_i.b_parity];

  always_ff @(posedge clk_i) begin
    if (slot_start_i) begin
      so_q <= slot_so;
    end
  end

  // Delay the F and B records
  always_ff @(posedge clk_i) begin
    f_rec_q <= f_rec_i;
    b_rec_q <= b_rec_i;
  end

  // Switch the BMU parities with the first record of each stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= '0;
    end else begin
      if (rec_load) begin
        parity_q[STR_FA] <= slot_q.fa_parity;
        parity_q[STR_BA] <= slot_q.ba_parity;
      end
      if (lag_rec_load) begin
        parity_q[STR_F] <= slot_q.f_parity;
        parity_q[STR_B] <= slot_q.b_parity;
      end
    end
  end

  // Delay the B record fields to the step
  always_ff @(posedge clk_i) begin
    bit_info_q[0] <= '{
        y: b_rec_q.y0,
        erase: b_rec_q.erase,
        known: b_rec_q.known,
        gap: b_rec_q.gap
    };
    for (int unsigned stage = 1; stage < RecToStep; stage++) begin
      bit_info_q[stage] <= bit_info_q[stage-1];
    end
  end

  // Count the 64 acquisition steps
  // Every engine has its own copy of the step-0 flag, so that no flag drives the start
  // selects of all four. F and B copy the acquisition end states in the cycle of step 0 of FA
  // and BA, which is the last cycle those states are held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_active_q    <= 1'b0;
      acq_step_q      <= '0;
      start_q[STR_FA] <= 1'b0;
      start_q[STR_BA] <= 1'b0;
      run_q[STR_FA]   <= 1'b0;
      run_q[STR_BA]   <= 1'b0;
      load_q          <= '0;
      f_from_acq_q    <= 1'b0;
      b_from_acq_q    <= 1'b0;
    end else if (acq_load) begin
      acq_active_q    <= 1'b1;
      acq_step_q      <= '0;
      start_q[STR_FA] <= 1'b1;
      start_q[STR_BA] <= 1'b1;
      run_q[STR_FA]   <= slot_q.fa_valid;
      run_q[STR_BA]   <= slot_q.ba_valid;
      load_q[STR_F]   <= 1'b1;
      load_q[STR_B]   <= 1'b1;
      f_from_acq_q    <= slot_q.f_from_acq;
      b_from_acq_q    <= slot_q.b_from_acq;
    end else if (acq_active_q) begin
      start_q[STR_FA] <= 1'b0;
      start_q[STR_BA] <= 1'b0;
      load_q          <= '0;
      acq_step_q      <= acq_step_q + WIN_IDX_W'(1);
      if (acq_step_q == LastStep) begin
        acq_active_q  <= 1'b0;
        run_q[STR_FA] <= 1'b0;
        run_q[STR_BA] <= 1'b0;
      end
    end
  end

  // Count the 64 steps of F and B and pick the alpha directions
  // F writes in the direction opposite to the F job before it, which is the one B reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_active_q  <= 1'b0;
      step_first_q   <= 1'b0;
      start_q[STR_F] <= 1'b0;
      start_q[STR_B] <= 1'b0;
      step_q         <= '0;
      run_q[STR_F]   <= 1'b0;
      run_q[STR_B]   <= 1'b0;
      write_dir_q    <= 1'b0;
      read_dir_q     <= 1'b0;
      last_dir_q     <= 1'b0;
    end else if (step_load) begin
      step_active_q  <= 1'b1;
      step_first_q   <= 1'b1;
      start_q[STR_F] <= 1'b1;
      start_q[STR_B] <= 1'b1;
      step_q         <= '0;
      run_q[STR_F]   <= slot_q.f_valid;
      run_q[STR_B]   <= slot_q.b_valid;
      write_dir_q    <= last_dir_q ^ slot_q.f_valid;
      read_dir_q     <= last_dir_q;
      last_dir_q     <= last_dir_q ^ slot_q.f_valid;
    end else if (step_active_q) begin
      step_first_q   <= 1'b0;
      start_q[STR_F] <= 1'b0;
      start_q[STR_B] <= 1'b0;
      step_q         <= step_q + WIN_IDX_W'(1);
      if (step_q == LastStep) begin
        step_active_q <= 1'b0;
        run_q[STR_F]  <= 1'b0;
        run_q[STR_B]  <= 1'b0;
      end
    end
  end

  // Drive the engines and BMUs
  assign f_rec_o   = f_rec_q;
  assign b_rec_o   = b_rec_q;
  assign parity_o  = parity_q;
  assign start_o   = start_q;
  assign run_o     = run_q;
  assign load_o    = load_q;
  assign f_chain_o = f_from_acq_q;
  assign b_chain_o = b_from_acq_q;

  // Align the a-priori term with the step costs
  always_ff @(posedge clk_i) begin
    apri_q <= apri_i;
  end

  // Write alpha[k] at step k, except alpha[63]
  assign alpha_we       = run_q[STR_F] && step_q != LastStep;
  assign alpha_waddr    = write_dir_q ? ~step_q : step_q;

  // Read alpha[k] one step ahead of its use
  // The entry is read in the cycle before F overwrites it.
  assign alpha_re       = run_q[STR_B] && step_q != LastStep;
  assign alpha_read_bit = LastRead - step_q;
  assign alpha_raddr    = read_dir_q ? ~alpha_read_bit : alpha_read_bit;

  bhr_ram_1r1w #(
      .DEPTH(WIN_BITS),
      .WIDTH(AlphaW)
  ) u_alpha (
      .clk_i  (clk_i),
      .we_i   (alpha_we),
      .waddr_i(alpha_waddr),
      .wdata_i(alpha_i),
      .re_i   (alpha_re),
      .raddr_i(alpha_raddr),
      .rdata_o(alpha_rdata)
  );

  // Keep alpha[63] out of the RAM
  // At back-to-back slots its entry would be written in the last cycle of one slot and
  // needed in the first cycle of the next, which leaves no legal read cycle.
  always_ff @(posedge clk_i) begin
    if (run_q[STR_F] && step_q == LastStep) begin
      alpha_last_q <= alpha_i;
    end
  end

  // Hand the LLR former the B step
  assign alpha_o = step_first_q ? alpha_last_q : alpha_rdata;
  assign apri_o  = apri_q;
  assign so_o    = so_q;
  assign idx_o   = ~step_q;
  assign y_o     = bit_info_q[RecToStep-1].y;
  assign erase_o = bit_info_q[RecToStep-1].erase;
  assign known_o = bit_info_q[RecToStep-1].known;
  assign gap_o   = bit_info_q[RecToStep-1].gap;

  // Hand the merge its descriptor in the cycle before the first LLR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= win_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_load) begin
      win_q <= slot_q.b_win;
    end
  end

  assign win_valid_o = win_valid_q;
  assign win_o       = win_q;

  // Check the lead-in fits between slots and matches the merge's figure
  `BHR_ASSERT_INIT(LeadFits_A, REC_LAT >= 2 && WinLead < SLOT_CYCLES)
  `BHR_ASSERT_INIT(WinLead_A, WinLead == WIN_LEAD)
  `BHR_ASSERT_INIT(ChainLag_A, CHAIN_LAG == 1)

  // Check the slots
  `BHR_ASSERT_KNOWN(SlotStartKnown_A, slot_start_i)
  `BHR_ASSERT(SlotKnown_A, slot_start_i |-> !$isunknown(slot_i))
  `BHR_ASSERT(WindowEmpty_A, slot_start_i |-> slot_i.b_win.empty == !slot_i.b_valid)
  `BHR_ASSERT(ForwardStart_A,
              slot_start_i && slot_i.f_from_acq |-> slot_i.f_valid && slot_q.fa_valid)
  `BHR_ASSERT(BackwardStart_A,
              slot_start_i && slot_i.b_from_acq |-> slot_i.b_valid && slot_q.ba_valid)
  `BHR_ASSERT(AlphaSource_A, slot_start_i && slot_i.b_valid |-> slot_q.f_valid)
  `BHR_ASSERT(ScaleKnown_A, slot_start_i && slot_i.b_valid |-> !$isunknown(slot_so))

  // Check the alpha buffer ports
  `BHR_ASSERT(AlphaCollision_A, !(alpha_we && alpha_re && alpha_waddr == alpha_raddr))

  // Check the descriptor
  `BHR_ASSERT_KNOWN(WinValidKnown_A, win_valid_o)
  `BHR_ASSERT(WinKnown_A, win_valid_o |-> !$isunknown(win_o))

`ifndef SYNTHESIS
  // Slot spacing
  int unsigned since_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_slot_q <= SLOT_CYCLES;
    end else if (slot_start_i) begin
      since_slot_q <= 1;
    end else if (since_slot_q < SLOT_CYCLES) begin
      since_slot_q <= since_slot_q + 1;
    end
  end

  `BHR_ASSERT(SlotSpacing_A, slot_start_i |-> since_slot_q >= SLOT_CYCLES)
  `BHR_COVER(SlotsBackToBack_C, slot_start_i && since_slot_q == SLOT_CYCLES && slot_q.b_valid)

  // Writer of every alpha entry, by F job number
  int alpha_writer_q[WIN_BITS];
  int alpha_last_writer_q;
  int f_job_q;
  int b_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < WIN_BITS; entry++) begin
        alpha_writer_q[entry] <= -1;
      end
      alpha_last_writer_q <= -1;
      f_job_q <= 0;
      b_source_q <= -1;
    end else begin
      if (step_load) begin
        b_source_q <= f_job_q;
        if (slot_q.f_valid) begin
          f_job_q <= f_job_q + 1;
        end
      end
      if (alpha_we) begin
        alpha_writer_q[alpha_waddr] <= f_job_q;
      end
      if (run_q[STR_F] && step_q == LastStep) begin
        alpha_last_writer_q <= f_job_q;
      end
    end
  end

  // Check that every read follows the write it needs and precedes the next one
  `BHR_ASSERT(AlphaReadOrder_A, alpha_re |-> alpha_writer_q[alpha_raddr] == b_source_q)
  `BHR_ASSERT(AlphaLastOrder_A, run_q[STR_B] && step_first_q |-> alpha_last_writer_q == b_source_q)
  `BHR_COVER(FromForwardAcq_C, step_first_q && run_q[STR_F] && f_from_acq_q)
  `BHR_COVER(FromBackwardAcq_C, step_first_q && run_q[STR_B] && b_from_acq_q)
  `BHR_COVER(ReadBeforeWrite_C, alpha_we && alpha_re)
`endif

endmodule
