// ============================================================================
// el_tcp_ticket.v : verdict phases of frames sent without a verdict
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_ticket (
    input wire clk,
    input wire rst_n,

    // frame enqueued without a verdict
    input wire                   issue_valid,
    input wire [EL_PKT_ID_W-1:0] issue_pkt,

    // verdict of el_act
    input wire                   done_valid,
    input wire [EL_PKT_ID_W-1:0] done_pkt,

    // phase count and frames still without a verdict per phase
    output reg  [EL_TCP_TICKET_W-1:0] ticket,
    output wire [      EL_PKT_ID_W:0] open_count0,
    output wire [      EL_PKT_ID_W:0] open_count1
);

  localparam integer PKTS = 1 << EL_PKT_ID_W;

  // ==========================================================================
  // Phase of each frame
  // ==========================================================================
  reg  phase;
  reg  done_s1;
  wire done_phase_s1;

  el_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(PKTS)
  ) u_phase_ram (
      .clk  (clk),
      .re   (done_valid),
      .raddr(done_pkt),
      .rdata(done_phase_s1),
      .we   (issue_valid),
      .waddr(issue_pkt),
      .wdata(phase)
  );

  // ==========================================================================
  // Open frames per phase
  // ==========================================================================
  // The older phase closes once its last verdict is in. The phase count then
  // moves on, and new frames count in the phase that was closed.
  reg [EL_PKT_ID_W:0] open0;
  reg [EL_PKT_ID_W:0] open1;
  wire [EL_PKT_ID_W:0] add0 = {{EL_PKT_ID_W{1'b0}}, issue_valid && !phase};
  wire [EL_PKT_ID_W:0] add1 = {{EL_PKT_ID_W{1'b0}}, issue_valid && phase};
  wire [EL_PKT_ID_W:0] sub0 = {{EL_PKT_ID_W{1'b0}}, done_s1 && !done_phase_s1};
  wire [EL_PKT_ID_W:0] sub1 = {{EL_PKT_ID_W{1'b0}}, done_s1 && done_phase_s1};
  wire older_closed = phase ? (open0 == {(EL_PKT_ID_W + 1) {1'b0}}) :
      (open1 == {(EL_PKT_ID_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase   <= 1'b0;
      ticket  <= {EL_TCP_TICKET_W{1'b0}};
      open0   <= {(EL_PKT_ID_W + 1) {1'b0}};
      open1   <= {(EL_PKT_ID_W + 1) {1'b0}};
      done_s1 <= 1'b0;
    end else begin
      done_s1 <= done_valid;
      open0   <= open0 + add0 - sub0;
      open1   <= open1 + add1 - sub1;
      if (older_closed) begin
        phase  <= !phase;
        ticket <= ticket + 1'b1;
      end
    end
  end

  assign open_count0 = open0;
  assign open_count1 = open1;

endmodule
