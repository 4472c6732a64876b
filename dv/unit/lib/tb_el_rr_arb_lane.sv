// ============================================================================
// tb_el_rr_arb_lane.sv : one el_rr_arb instance with driver and model
// ============================================================================

module tb_el_rr_arb_lane
  import el_lib_tb_pkg::*;
#(
    parameter int N    = 4,
    parameter int SEED = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  int   request_percent,
    input  int   accept_percent,
    output int   grant_total
);

  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic         accept;

  el_rr_arb #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .grant (grant),
      .accept(accept)
  );

  // Read through a ref argument, which lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned state;
  /* verilator lint_on UNUSEDSIGNAL */
  int          pointer;
  int          last_grant[N];
  int          cycle;

  function automatic logic [N-1:0] expected_grant();
    for (int offset = 0; offset < N; offset++) begin
      int index = (pointer + offset) % N;
      if (req[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  initial begin
    state       = SEED;
    grant_total = 0;
    req         = '0;
    accept      = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= 0;
      cycle   <= 0;
      req     <= '0;
      accept  <= 1'b0;
      for (int index = 0; index < N; index++) last_grant[index] <= 0;
    end else begin
      cycle <= cycle + 1;

      // Grant against the model
      if (grant != expected_grant())
        $fatal(1, "FAIL rr_arb %0d: req %b grant %b expected %b", N, req, grant, expected_grant());

      // Starvation bound under accept
      for (int index = 0; index < N; index++) begin
        if (req[index] && accept_percent == 100 && cycle - last_grant[index] > N + 1)
          $fatal(
              1, "FAIL rr_arb %0d: requester %0d waited %0d", N, index, cycle - last_grant[index]
          );
      end

      if (accept && (grant != '0)) begin
        for (int index = 0; index < N; index++) begin
          if (grant[index]) begin
            pointer           <= (index + 1) % N;
            last_grant[index] <= cycle;
          end
        end
        grant_total <= grant_total + 1;
      end
      for (int index = 0; index < N; index++) begin
        if (!req[index]) last_grant[index] <= cycle;
      end

      // Drive
      for (int index = 0; index < N; index++) begin
        req[index] <= chance(state, request_percent);
      end
      accept <= chance(state, accept_percent);
    end
  end

endmodule
