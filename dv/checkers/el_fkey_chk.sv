// ============================================================================
// el_fkey_chk.sv : flow key handshake and record checker
// ============================================================================

`include "el_defs.vh"

module el_fkey_chk #(
    parameter int FLOWS_LOG2 = 20
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fc_valid,
    input logic [   EL_PTYPE_W-1:0] fc_ptype,
    input logic [     EL_AUX_W-1:0] fc_aux,
    input logic [EL_KEY_V6_LSB-1:0] fc_key,
    input logic [  EL_BUCKET_W-1:0] fc_bucket1,
    input logic [  EL_BUCKET_W-1:0] fc_bucket2
);

  localparam logic [EL_BUCKET_W-1:0] BUCKET_MASK = EL_BUCKET_W'((1 << (FLOWS_LOG2 - 1)) - 1);

  logic [143:0] key_lo_end;
  logic [143:0] key_hi_end;
  logic [  7:0] key_proto;

  assign key_lo_end = {
    fc_key[EL_KEY_ADDR_LO_LSB+:EL_KEY_ADDR_LO_W], fc_key[EL_KEY_PORT_LO_LSB+:EL_KEY_PORT_LO_W]
  };
  assign key_hi_end = {
    fc_key[EL_KEY_ADDR_HI_LSB+:EL_KEY_ADDR_HI_W], fc_key[EL_KEY_PORT_HI_LSB+:EL_KEY_PORT_HI_W]
  };
  assign key_proto = fc_key[EL_KEY_PROTO_LSB+:EL_KEY_PROTO_W];

  // Buckets inside the table, and distinct
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_valid |-> ((fc_bucket1 & ~BUCKET_MASK) == '0) && ((fc_bucket2 & ~BUCKET_MASK) == '0))
  else $error("el_fkey_chk: bucket outside the table");

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> (fc_bucket1 != fc_bucket2))
  else $error("el_fkey_chk: both buckets equal");

  // Canonical order and record type
  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> (key_lo_end <= key_hi_end))
  else $error("el_fkey_chk: key ends out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_valid |-> ((key_proto == EL_PROTO_TCP) || (key_proto == EL_PROTO_UDP)))
  else $error("el_fkey_chk: key protocol not TCP or UDP");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_valid |-> (fc_ptype == EL_PTYPE_PKT) && (fc_aux == '0))
  else $error("el_fkey_chk: record not a plain packet");

endmodule

bind el_fkey el_fkey_chk #(
    .FLOWS_LOG2(FLOWS_LOG2)
) u_el_fkey_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fc_valid  (fc_valid),
    .fc_ptype  (fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]),
    .fc_aux    (fc_pkt[EL_PKT_AUX_LSB+:EL_AUX_W]),
    .fc_key    (fc_key[EL_KEY_V6_LSB-1:0]),
    .fc_bucket1(fc_bucket1),
    .fc_bucket2(fc_bucket2)
);

bind el_fkey el_hs_chk #(
    .WIDTH(EL_PRS_DESC_W)
) u_el_fkey_in_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (prs_valid),
    .ready  (prs_ready),
    .payload(prs_desc)
);

bind el_fkey el_hs_chk #(
    .WIDTH(EL_PKT_W + EL_KEY_W + 2 * EL_BUCKET_W + EL_FP_W)
) u_el_fkey_out_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (fc_valid),
    .ready  (fc_ready),
    .payload({fc_pkt, fc_key, fc_bucket1, fc_bucket2, fc_fp})
);
