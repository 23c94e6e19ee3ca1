// Multiplier partial products

`include "bhr_assert.svh"

module bhr_rls_pp #(
    parameter int unsigned A_W = 8,
    parameter bit A_SIGNED = 1'b1,
    parameter int unsigned B_W = 8,
    parameter bit B_SIGNED = 1'b1,
    parameter int unsigned WIDTH = A_W + B_W
) (
    input  logic [A_W-1:0]            a_i,
    input  logic [B_W-1:0]            b_i,
    output logic [  B_W:0][WIDTH-1:0] rows_o
);

  // Sum of the constants that the sign handling leaves out of the rows, modulo 2^WIDTH
  // A signed row is stored with its sign bit inverted, which adds 2^(A_W-1) to it. The row of a
  // negative multiplier bit holds the complement of the multiplicand, which is one less than its
  // negation.
  function automatic logic [WIDTH-1:0] offset();
    logic [WIDTH-1:0] total;
    total = '0;
    for (int unsigned row = 0; row < B_W; row++) begin
      if (B_SIGNED && row == B_W - 1) begin
        total = total + (WIDTH'(1) << row);
        if (!A_SIGNED) begin
          total = total - (WIDTH'(1) << (A_W + row));
        end
      end
      if (A_SIGNED) begin
        total = total - (WIDTH'(1) << (A_W - 1 + row));
      end
    end
    return total;
  endfunction

  localparam logic [WIDTH-1:0] Offset = offset();

  for (genvar row = 0; row < B_W; row++) begin : g_row
    logic [A_W-1:0] selected;
    logic [A_W-1:0] term;

    assign selected = a_i & {A_W{b_i[row]}};

    // Complement the top row of a signed multiplier
    if (B_SIGNED && row == B_W - 1) begin : g_negative
      assign term[A_W-2:0] = ~selected[A_W-2:0];
      assign term[A_W-1]   = A_SIGNED ? selected[A_W-1] : ~selected[A_W-1];
    end else begin : g_positive
      assign term[A_W-2:0] = selected[A_W-2:0];
      assign term[A_W-1]   = A_SIGNED ? ~selected[A_W-1] : selected[A_W-1];
    end

    assign rows_o[row] = WIDTH'(term) << row;
  end

  assign rows_o[B_W] = Offset;

  `BHR_ASSERT_INIT(OperandWidths_A, A_W >= 2 && B_W >= 2)
  `BHR_ASSERT_INIT(ProductFits_A, WIDTH >= A_W)

endmodule
