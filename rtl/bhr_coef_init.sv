// Bank initialization pass

`include "bhr_assert.svh"

module bhr_coef_init
  import bhr_pkg::*;
#(
    localparam int unsigned AddrW = PAT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          start_i,
    input bhr_bank_cfg_t cfg_i,

    output logic busy_o,
    output logic writing_o,
    output logic finish_o,

    output logic                       write_o,
    output logic           [AddrW-1:0] write_addr_o,
    output bhr_rls_state_t             write_state_o,
    output logic                       convert_o
);

  localparam int unsigned Entries = 2 ** AddrW;
  localparam int unsigned TermW = SAMPLE_W + 1;
  localparam int unsigned SumW = SAMPLE_W + 2;
  localparam int unsigned Taps = 3;

  typedef enum logic [1:0] {
    PassIdle,
    PassLoad,
    PassDrain,
    PassIssue
  } pass_state_e;

  pass_state_e state_q, state_d;
  logic [AddrW-1:0] index_q, index_d;
  logic drain_q, drain_d;

  // Target terms for a symbol of +1 and of -1
  logic signed [TermW-1:0] plus_q[Taps];
  logic signed [TermW-1:0] minus_q[Taps];
  logic [VAR_W-1:0] init_var_q;
  logic [RLS_P_W-1:0] init_delta_q;

  logic write_q;
  logic last_q;
  logic [AddrW-1:0] addr_q;
  bhr_rls_state_t entry_q;
  bhr_rls_state_t entry_d;
  logic [PAT_W-1:0] pattern;

  // Sum the ideal response over three symbols, newest first
  function automatic logic signed [RLS_MEAN_W-1:0] ideal_mean(
      input logic [Taps-1:0] bits, input logic signed [TermW-1:0] plus[Taps],
      input logic signed [TermW-1:0] minus[Taps]);
    logic signed [SumW-1:0] sum;
    sum = '0;
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      sum = sum + SumW'(bits[tap] ? plus[tap] : minus[tap]);
    end
    return RLS_MEAN_W'(sum) <<< RLS_MEAN_FRAC;
  endfunction

  // Sequence the pass
  // A commanded pass counts its drain on the entry index, so that the updates issued before the
  // command have written back and converted before the first write of the pass.
  always_comb begin
    state_d = state_q;
    index_d = index_q;
    drain_d = drain_q;
    unique case (state_q)
      PassIdle: ;
      PassLoad: begin
        state_d = drain_q ? PassDrain : PassIssue;
        index_d = '0;
      end
      PassDrain: begin
        index_d = index_q + 1'b1;
        if (index_q == AddrW'(INIT_DRAIN - 1)) begin
          state_d = PassIssue;
          index_d = '0;
        end
      end
      PassIssue: begin
        index_d = index_q + 1'b1;
        if (index_q == AddrW'(Entries - 1)) begin
          state_d = PassIdle;
        end
      end
      default:  state_d = PassIdle;
    endcase
    if (start_i) begin
      state_d = PassLoad;
      drain_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PassLoad;
      index_q <= '0;
      drain_q <= 1'b0;
      write_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      drain_q <= drain_d;
      write_q <= state_q == PassIssue && !start_i;
      last_q  <= index_q == AddrW'(Entries - 1);
    end
  end

  // Capture the configuration once a pass
  always_ff @(posedge clk_i) begin
    if (state_q == PassLoad) begin
      plus_q[0] <= TermW'(cfg_i.g0);
      plus_q[1] <= TermW'(cfg_i.g1);
      plus_q[2] <= TermW'(cfg_i.g2);
      minus_q[0] <= -TermW'(cfg_i.g0);
      minus_q[1] <= -TermW'(cfg_i.g1);
      minus_q[2] <= -TermW'(cfg_i.g2);
      init_var_q <= cfg_i.init_var;
      init_delta_q <= cfg_i.init_delta;
    end
  end

  // Build entry {copy, pattern} from the target
  always_comb begin
    pattern = index_q[PAT_W-1:0];
    entry_d = '0;
    entry_d.m0 = ideal_mean(pattern[2:0], plus_q, minus_q);
    entry_d.m1 = ideal_mean(pattern[3:1], plus_q, minus_q);
    entry_d.m2 = ideal_mean(pattern[4:2], plus_q, minus_q);
    entry_d.s2 = init_var_q;
    entry_d.p11 = init_delta_q;
    entry_d.p22 = init_delta_q;
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    addr_q  <= index_q;
  end

  // Write both copies, convert once into both detector copies
  assign write_o = write_q;
  assign write_addr_o = addr_q;
  assign write_state_o = entry_q;
  assign convert_o = write_q && !addr_q[AddrW-1];

  assign finish_o = write_q && last_q;
  assign busy_o = state_q != PassIdle || write_q;
  assign writing_o = busy_o && state_q != PassDrain && !(state_q == PassLoad && drain_q);

  // Check the pass
  `BHR_ASSERT_INIT(MeanFits_A, SumW + RLS_MEAN_FRAC <= RLS_MEAN_W)
  `BHR_ASSERT_INIT(DrainFits_A, INIT_DRAIN <= Entries)
  `BHR_ASSERT_KNOWN(StartKnown_A, start_i)
  `BHR_ASSERT(FinishEndsBusy_A, finish_o && !start_i |=> !busy_o)
  `BHR_ASSERT(WriteOnlyWhenBusy_A, write_o |-> writing_o)
  `BHR_ASSERT(DrainBeforeWrites_A, state_q == PassDrain |-> !write_q)

endmodule
