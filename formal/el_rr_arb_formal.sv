// ============================================================================
// el_rr_arb_formal.sv : proof harness for el_rr_arb
// ============================================================================

module el_rr_arb_formal #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         accept
);

  logic [N-1:0] grant;

  // Reset in the first cycle
  logic formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  el_rr_arb #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .grant (grant),
      .accept(accept)
  );

  el_rr_arb_chk #(
      .N(N)
  ) u_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .grant (grant),
      .accept(accept)
  );

endmodule
