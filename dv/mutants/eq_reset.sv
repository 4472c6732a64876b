// ============================================================================
// eq_reset.sv : miter wrapper with reset in the first cycle
// ============================================================================

module eq_reset (
    input wire clk
);

  reg started;
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Reset is held in the first cycle and free afterwards
  (* anyseq *) wire rst_n_free;

  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(started && rst_n_free)
  );

endmodule
