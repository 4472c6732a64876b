// ============================================================================
// el_hs_chk.sv : valid/ready handshake checker
// ============================================================================

module el_hs_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // Valid held
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("el_hs_chk: valid dropped before ready in %m");

  // Payload stable
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("el_hs_chk: payload changed while stalled in %m");

  // Known valid
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("el_hs_chk: valid unknown after reset in %m");

endmodule
