// Record headers through the interpolator and the FIR

module m065_delay
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_hdr_t hdr_i,
    input jeq_instants_t [READERS-1:0] instants_i,
    input jeq_end_t end_i,
    input jeq_out_t [READERS-1:0][WINDOW_DEPTH-1:0] window_i,
    input jeq_u_lanes_t u_other_i,
    input jeq_coefs_t coef_i
);

  localparam int unsigned Delay = 5;

  jeq_hdr_t interp_hdr;
  jeq_u_lanes_t interp_u;
  jeq_end_t interp_end;
  jeq_hdr_t fir_hdr;
  jeq_y_lanes_t fir_y;
  jeq_out_lanes_t fir_out;
  jeq_end_t fir_end;

  bhr_jeq_interp #(
      .Reader(0)
  ) u_interp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hdr_i     (hdr_i),
      .instants_i(instants_i),
      .end_i     (end_i),
      .window_i  (window_i),
      .hdr_o     (interp_hdr),
      .u_o       (interp_u),
      .end_o     (interp_end)
  );

  bhr_jeq_fir u_fir (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hdr_i (interp_hdr),
      .u_i   ({u_other_i, interp_u}),
      .end_i (interp_end),
      .coef_i(coef_i),
      .hdr_o (fir_hdr),
      .y_o   (fir_y),
      .out_o (fir_out),
      .end_o (fir_end)
  );

  // Delay line of the headers
  jeq_hdr_t [Delay-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[Delay-2:0], hdr_i};
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start in reset
    if (first_q) assume (!rst_ni);

    if (rst_ni && !first_q) assert (fir_hdr == line_q[Delay-1]);
  end

endmodule
