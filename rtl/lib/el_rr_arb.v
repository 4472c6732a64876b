// ============================================================================
// el_rr_arb.v : round-robin arbiter with accept
// ============================================================================

module el_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    output wire [N-1:0] grant,
    input  wire         accept
);

  // Priority mask: requesters at or above the pointer
  reg  [N-1:0] arb_mask;

  wire [N-1:0] arb_masked_req = req & arb_mask;
  wire [N-1:0] arb_masked_grant = arb_masked_req & (~arb_masked_req + 1'b1);
  wire [N-1:0] arb_plain_grant = req & (~req + 1'b1);
  wire [N-1:0] arb_grant = (|arb_masked_req) ? arb_masked_grant : arb_plain_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (accept && (|arb_grant)) begin
      arb_mask <= ~((arb_grant << 1) - 1'b1);
    end
  end

  assign grant = arb_grant;

endmodule
