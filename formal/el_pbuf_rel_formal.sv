// ============================================================================
// el_pbuf_rel_formal.sv : proof harness for the el_pbuf release engine
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_rel_formal #(
    parameter int CELLS      = 4,
    parameter int FLOWS      = 2,
    parameter int PKT_WIDTH  = $clog2(CELLS),
    parameter int FLOW_WIDTH = $clog2(FLOWS),
    parameter bit REACH      = 0,
    parameter bit DIRECT     = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tcp_valid,
    input logic [ PKT_WIDTH-1:0] tcp_pkt,
    input logic [FLOW_WIDTH-1:0] tcp_flow,
    input logic                  tcp_tracked,
    input logic                  tcp_vd_valid,
    input logic [           1:0] tcp_verdict,
    input logic                  tcp_end,
    input logic                  act_valid,
    input logic [ PKT_WIDTH-1:0] act_pkt,
    input logic [           1:0] act_verdict,
    input logic                  prs_vd_valid,
    input logic [ PKT_WIDTH-1:0] prs_vd_pkt,
    input logic [           1:0] prs_vd_verdict,
    input logic                  rsm_vd_valid,
    input logic [ PKT_WIDTH-1:0] rsm_vd_pkt,
    input logic                  fill_valid,
    input logic [FLOW_WIDTH-1:0] fill_flow,
    input logic                  rel_ready
);

  localparam int REL_WIDTH = PKT_WIDTH + FLOW_WIDTH + EL_PBUF_RL_FLAGS_W;

  logic                 tcp_ready;
  logic                 act_ready;
  logic                 prs_vd_ready;
  logic                 rsm_vd_ready;
  logic                 rel_valid;
  logic [REL_WIDTH-1:0] rel;
  logic                 busy;

  // Reset in the first cycle
  logic                 formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  el_pbuf_rel #(
      .CELLS   (CELLS),
      .PKT_ID_W(PKT_WIDTH),
      .FLOWS   (FLOWS),
      .FLOW_W  (FLOW_WIDTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tcp_valid     (tcp_valid),
      .tcp_ready     (tcp_ready),
      .tcp_pkt       (tcp_pkt),
      .tcp_flow      (tcp_flow),
      .tcp_tracked   (tcp_tracked),
      .tcp_vd_valid  (tcp_vd_valid),
      .tcp_verdict   (tcp_verdict),
      .tcp_end       (tcp_end),
      .act_valid     (act_valid),
      .act_ready     (act_ready),
      .act_pkt       (act_pkt),
      .act_verdict   (act_verdict),
      .prs_vd_valid  (prs_vd_valid),
      .prs_vd_ready  (prs_vd_ready),
      .prs_vd_pkt    (prs_vd_pkt),
      .prs_vd_verdict(prs_vd_verdict),
      .rsm_vd_valid  (rsm_vd_valid),
      .rsm_vd_ready  (rsm_vd_ready),
      .rsm_vd_pkt    (rsm_vd_pkt),
      .fill_valid    (fill_valid),
      .fill_flow     (fill_flow),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel           (rel),
      .busy          (busy)
  );

  el_pbuf_rel_chk #(
      .CELLS        (CELLS),
      .PKT_WIDTH    (PKT_WIDTH),
      .FLOWS        (FLOWS),
      .FLOW_WIDTH   (FLOW_WIDTH),
      .ASSUME_INPUTS(1'b1)
  ) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .tcp_valid     (tcp_valid),
      .tcp_ready     (tcp_ready),
      .tcp_pkt       (tcp_pkt),
      .tcp_flow      (tcp_flow),
      .tcp_tracked   (tcp_tracked),
      .tcp_vd_valid  (tcp_vd_valid),
      .tcp_verdict   (tcp_verdict),
      .tcp_end       (tcp_end),
      .act_valid     (act_valid),
      .act_ready     (act_ready),
      .act_pkt       (act_pkt),
      .act_verdict   (act_verdict),
      .prs_vd_valid  (prs_vd_valid),
      .prs_vd_ready  (prs_vd_ready),
      .prs_vd_pkt    (prs_vd_pkt),
      .prs_vd_verdict(prs_vd_verdict),
      .rsm_vd_valid  (rsm_vd_valid),
      .rsm_vd_ready  (rsm_vd_ready),
      .rsm_vd_pkt    (rsm_vd_pkt),
      .fill_valid    (fill_valid),
      .fill_flow     (fill_flow),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel_pkt       (rel[EL_PBUF_RL_PKT_LSB+:PKT_WIDTH]),
      .rel_flow      (rel[PKT_WIDTH+:FLOW_WIDTH]),
      .rel_unpin     (rel[PKT_WIDTH+FLOW_WIDTH]),
      .rel_fwd       (rel[PKT_WIDTH+FLOW_WIDTH+1]),
      .busy          (busy)
  );

  // The reach task expects this to fail: the second packet of a flow leaves
  // within the bounded depth, so the order property is exercised there.
  if (REACH) begin : g_reach
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_chk.rel_fire && u_chk.rel_tracked && (u_chk.rel_seq == 1)));
  end

  // The direct task gives every packet its verdict with the enqueue and never
  // stalls the release queue, which brings a blocked flow and the reuse of
  // packet numbers within its depth.
  if (DIRECT) begin : g_direct
    always_comb begin
      assume (!act_valid && !prs_vd_valid && !rsm_vd_valid);
      assume (!tcp_valid || (tcp_vd_valid && tcp_tracked));
      assume (rel_ready);
    end
  end

endmodule
