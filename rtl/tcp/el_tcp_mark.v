// ============================================================================
// el_tcp_mark.v : rule drop applied to a context view
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_mark (
    input  wire                     enable,
    input  wire [    EL_TCPV_W-1:0] view,
    input  wire [EL_TCP_MARK_W-1:0] mark,
    output reg  [    EL_TCPV_W-1:0] view_out
);

  // ==========================================================================
  // Rules of el_fcache's context port
  // ==========================================================================
  // A mark of another epoch is discarded. The action bits are added, and a
  // direction's DROPSEQ is taken while no drop of that direction is
  // recorded, or when the new mark lies before the recorded one.
  wire same_epoch = (view[EL_TCPV_EPOCH_LSB+:EL_EPOCH_W] ==
                     mark[EL_TCP_MARK_EPOCH_LSB+:EL_EPOCH_W]);
  wire apply = enable && same_epoch;
  wire [1:0] mark_valid = {mark[EL_TCP_MARK_VALID1], mark[EL_TCP_MARK_VALID0]};
  wire [63:0] mark_seq = {mark[EL_TCP_MARK_SEQ1_LSB+:32], mark[EL_TCP_MARK_SEQ0_LSB+:32]};
  wire [1:0] take_seq;

  genvar dir;
  generate
    for (dir = 0; dir < 2; dir = dir + 1) begin : g_dir
      wire [31:0] old_seq = view[dir*EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32];
      // only the sign of the distance is used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] distance = mark_seq[dir*32+:32] - old_seq;
      /* verilator lint_on UNUSEDSIGNAL */
      wire marked = view[EL_TCPV_ACT_LSB+EL_CTXA_DROPV0+dir] ||
          view[dir*EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+EL_TCPS_DROPV];
      assign take_seq[dir] = apply && mark_valid[dir] && (!marked || distance[31]);
    end
  endgenerate

  always @* begin
    view_out = view;
    if (apply) begin
      view_out[EL_TCPV_ACT_LSB+EL_CTXA_BLOCKED] = view[EL_TCPV_ACT_LSB+EL_CTXA_BLOCKED] ||
          mark[EL_TCP_MARK_BLOCKED];
      view_out[EL_TCPV_ACT_LSB+EL_CTXA_DROPV0] = view[EL_TCPV_ACT_LSB+EL_CTXA_DROPV0] ||
          mark_valid[0];
      view_out[EL_TCPV_ACT_LSB+EL_CTXA_DROPV1] = view[EL_TCPV_ACT_LSB+EL_CTXA_DROPV1] ||
          mark_valid[1];
    end
    if (take_seq[0]) view_out[EL_TCPV_DROP_LSB+:32] = mark_seq[0+:32];
    if (take_seq[1]) view_out[EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32] = mark_seq[32+:32];
  end

endmodule
