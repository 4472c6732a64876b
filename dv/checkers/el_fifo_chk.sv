// ============================================================================
// el_fifo_chk.sv : FIFO occupancy and handshake checker
// ============================================================================

module el_fifo_chk #(
    parameter int DEPTH       = 2,
    parameter int COUNT_WIDTH = 2,
    parameter bit EAGER_HEAD  = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // No push when full
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (int'(count) < DEPTH))
  else $error("el_fifo_chk: push while full in %m");

  // No pop when empty
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (count != '0))
  else $error("el_fifo_chk: output valid while empty in %m");

  // Count in range
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("el_fifo_chk: count out of range in %m");

  // Count follows transfers
  assert property (@(posedge clk) disable iff (!rst_n) ##1 int'(count) == int'($past(
      count
  )) + int'($past(
      push
  )) - int'($past(
      pop
  )))
  else $error("el_fifo_chk: count does not follow transfers in %m");

  // Output valid while not empty
  assert property (@(posedge clk) disable iff (!rst_n) EAGER_HEAD && (count != '0) |-> out_valid)
  else $error("el_fifo_chk: stored entry not shown at output in %m");

endmodule
