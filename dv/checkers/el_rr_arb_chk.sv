// ============================================================================
// el_rr_arb_chk.sv : round-robin grant and wait bound checker
// ============================================================================

module el_rr_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] grant,
    input logic         accept
);

  // ==========================================================================
  // Accepted grants to others per waiting requester
  // ==========================================================================
  localparam int WAIT_WIDTH = $clog2(N + 2);

  logic [N-1:0][WAIT_WIDTH-1:0] wait_count;
  logic                         taken;

  assign taken = accept && (grant != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (taken && grant[i])) begin
          wait_count[i] <= '0;
        end else if (taken && (wait_count[i] != '1)) begin
          wait_count[i] <= wait_count[i] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One grant at most
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else $error("el_rr_arb_chk: more than one grant in %m");

  // Grant only to a requester
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("el_rr_arb_chk: grant without request in %m");

  // Some grant while requested
  assert property (@(posedge clk) disable iff (!rst_n) (req == '0) || (grant != '0))
  else $error("el_rr_arb_chk: requests left without grant in %m");

  // Wait bound of N - 1 accepted grants to others
  for (genvar i = 0; i < N; i++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_count[i]) < N)
    else $error("el_rr_arb_chk: requester %0d passed over %0d times in %m", i, wait_count[i]);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  cover property (@(posedge clk) disable iff (!rst_n) (N > 1) && (int'(wait_count[0]) == N - 1));

endmodule
