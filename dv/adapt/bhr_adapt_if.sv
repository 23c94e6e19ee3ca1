// Update issue probe

interface bhr_adapt_if (
    input logic clk_i
);

  logic            valid;
  logic [4:0]      pattern;
  logic [3:0]      tag;
  logic [2:0][7:0] samples;
  logic [3:0]      forget_k;

endinterface
