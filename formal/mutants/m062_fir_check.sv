// Filtered headers follow the placement records

module m062_fir_check
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_hdr_t                                      place_hdr_i,
    input jeq_instants_t [READERS-1:0]                   place_instants_i,
    input jeq_end_t                                      place_end_i,
    input jeq_out_t      [READERS-1:0][WINDOW_DEPTH-1:0] window_i,
    input jeq_coefs_t                                    coef_i
);

  // Wire reader 0's interpolator and the filter as in the block
  jeq_hdr_t interp_hdr;
  jeq_u_lanes_t [READERS-1:0] interp_u;
  jeq_end_t interp_end;
  jeq_hdr_t fir_hdr;

  bhr_jeq_interp #(
      .Reader(0)
  ) u_interp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hdr_i     (place_hdr_i),
      .instants_i(place_instants_i),
      .end_i     (place_end_i),
      .window_i  (window_i),
      .hdr_o     (interp_hdr),
      .u_o       (interp_u[0]),
      .end_o     (interp_end)
  );

  // Leave reader 1's samples out, because they reach only the filter's data
  assign interp_u[1] = '0;

  bhr_jeq_fir u_fir (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hdr_i (interp_hdr),
      .u_i   (interp_u),
      .end_i (interp_end),
      .coef_i(coef_i),
      .hdr_o (fir_hdr),
      .y_o   (),
      .out_o (),
      .end_o ()
  );

  // Note the first placement record since reset
  logic placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= 1'b0;
    end else if (place_hdr_i.valid) begin
      placed_q <= 1'b1;
    end
  end

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Check that no filtered group comes before the first record
  always_comb begin
    if (fir_hdr.valid) begin
      assert (placed_q);
    end
  end

  // Reach a filtered group
  always_comb begin
    if (rst_ni) begin
      cover (fir_hdr.valid);
    end
  end

endmodule
