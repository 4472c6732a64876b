// ============================================================================
// el_prs.v : ingress parser
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs (
    input wire clk,
    input wire rst_n,

    // ingress from the MAC
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [EL_AXIS_DATA_W-1:0] s_axis_tdata,
    input  wire [EL_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                      s_axis_tlast,
    input  wire [    EL_TUSER_W-1:0] s_axis_tuser,

    // beats to the packet buffer
    output wire                      pbuf_valid,
    input  wire                      pbuf_ready,
    output wire [EL_AXIS_DATA_W-1:0] pbuf_data,
    output wire [EL_AXIS_KEEP_W-1:0] pbuf_keep,
    output wire                      pbuf_last,
    output wire [     EL_PORT_W-1:0] pbuf_port,
    input  wire                      pbuf_id_valid,
    input  wire [   EL_PKT_ID_W-1:0] pbuf_id,

    // verdicts of frames outside the flow path
    output wire                    pbuf_vd_valid,
    input  wire                    pbuf_vd_ready,
    output wire [ EL_PKT_ID_W-1:0] pbuf_vd_pkt,
    output wire [EL_VERDICT_W-1:0] pbuf_vd_verdict,

    // descriptors to the flow key
    output wire                     fkey_valid,
    input  wire                     fkey_ready,
    output wire [EL_PRS_DESC_W-1:0] fkey_desc,

    // configuration and status
    input  wire                    cfg_ingress_open,
    input  wire                    cfg_parse_err_fwd,
    output wire [EL_PRS_CNT_W-1:0] cnt_inc,
    output wire [    EL_LEN_W-1:0] cnt_bytes,
    output wire                    idle
);

  localparam [EL_PRS_FRAMES_W-1:0] FRAMES_LIMIT = EL_PRS_FRAMES[EL_PRS_FRAMES_W-1:0];

  // ==========================================================================
  // Ingress control
  // ==========================================================================
  reg                        prs_ready_q;
  reg                        prs_discard_q;
  reg                        prs_mid_q;
  reg  [EL_PRS_FRAMES_W-1:0] prs_outstanding_q;
  wire                       prs_beat_ready;
  wire                       prs_join;

  assign s_axis_tready = prs_ready_q && (prs_discard_q || prs_beat_ready);

  wire prs_accept = s_axis_tvalid && s_axis_tready;
  wire prs_take = prs_accept && !prs_discard_q;
  wire prs_take_last = prs_take && s_axis_tlast;
  wire prs_discard_last = prs_accept && prs_discard_q && s_axis_tlast;

  wire prs_discard_next = prs_discard_q && !prs_discard_last;
  wire prs_mid_next = prs_take ? !s_axis_tlast : prs_mid_q;
  wire [EL_PRS_FRAMES_W-1:0] prs_outstanding_next =
      prs_outstanding_q + {{(EL_PRS_FRAMES_W - 1) {1'b0}}, prs_take_last} -
      {{(EL_PRS_FRAMES_W - 1) {1'b0}}, prs_join};

  // The discard after reset runs whether or not ingress is open, so the tail
  // of a frame cut by the reset leaves the MAC during initialization.
  wire prs_ready_next = prs_discard_next ||
      ((cfg_ingress_open || prs_mid_next) && (prs_outstanding_next < FRAMES_LIMIT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_ready_q       <= 1'b0;
      prs_discard_q     <= 1'b1;
      prs_mid_q         <= 1'b0;
      prs_outstanding_q <= {EL_PRS_FRAMES_W{1'b0}};
    end else begin
      prs_ready_q       <= prs_ready_next;
      prs_discard_q     <= prs_discard_next;
      prs_mid_q         <= prs_mid_next;
      prs_outstanding_q <= prs_outstanding_next;
    end
  end

  // ==========================================================================
  // Beats to the packet buffer
  // ==========================================================================
  wire [EL_PRS_INGRESS_W-1:0] prs_beat_out;
  wire [                 1:0] prs_beat_count;

  el_fifo #(
      .WIDTH(EL_PRS_INGRESS_W),
      .DEPTH(2)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prs_take),
      .in_ready (prs_beat_ready),
      .in_data  ({s_axis_tuser[EL_PORT_W-1:0], s_axis_tlast, s_axis_tkeep, s_axis_tdata}),
      .out_valid(pbuf_valid),
      .out_ready(pbuf_ready),
      .out_data (prs_beat_out),
      .count    (prs_beat_count)
  );

  assign pbuf_data = prs_beat_out[0+:EL_AXIS_DATA_W];
  assign pbuf_keep = prs_beat_out[EL_AXIS_DATA_W+:EL_AXIS_KEEP_W];
  assign pbuf_last = prs_beat_out[EL_AXIS_DATA_W+EL_AXIS_KEEP_W];
  assign pbuf_port = prs_beat_out[EL_AXIS_DATA_W+EL_AXIS_KEEP_W+1+:EL_PORT_W];

  // ==========================================================================
  // Header pipeline
  // ==========================================================================
  wire                   eth_valid;
  wire [EL_PRS_BT_W-1:0] eth_beat;
  wire [EL_PRS_ST_W-1:0] eth_state;

  el_prs_eth u_eth (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prs_take),
      .in_data  (s_axis_tdata),
      .in_keep  (s_axis_tkeep),
      .in_last  (s_axis_tlast),
      .in_user  (s_axis_tuser),
      .out_valid(eth_valid),
      .out_beat (eth_beat),
      .out_state(eth_state)
  );

  wire                   ip_valid;
  wire [EL_PRS_BT_W-1:0] ip_beat;
  wire [EL_PRS_ST_W-1:0] ip_state;

  el_prs_ip u_ip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eth_valid),
      .in_beat  (eth_beat),
      .in_state (eth_state),
      .out_valid(ip_valid),
      .out_beat (ip_beat),
      .out_state(ip_state)
  );

  wire [EL_PRS_EXT_STAGES:0] ext_valid;
  wire [EL_PRS_BT_W-1:0] ext_beat[0:EL_PRS_EXT_STAGES];
  wire [EL_PRS_ST_W-1:0] ext_state[0:EL_PRS_EXT_STAGES];

  assign ext_valid[0] = ip_valid;
  assign ext_beat[0]  = ip_beat;
  assign ext_state[0] = ip_state;

  genvar stage;
  generate
    for (stage = 0; stage < EL_PRS_EXT_STAGES; stage = stage + 1) begin : g_ext
      el_prs_ext u_ext (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (ext_valid[stage]),
          .in_beat  (ext_beat[stage]),
          .in_state (ext_state[stage]),
          .out_valid(ext_valid[stage+1]),
          .out_beat (ext_beat[stage+1]),
          .out_state(ext_state[stage+1])
      );
    end
  endgenerate

  wire                      l4_valid;
  wire                      l4_first;
  wire                      l4_last;
  wire                      l4_error;
  wire [EL_AXIS_DATA_W-1:0] l4_data;
  wire [EL_AXIS_KEEP_W-1:0] l4_keep;
  wire [EL_PRS_INDEX_W-1:0] l4_index;
  wire                      l4_present;
  wire [EL_PRS_L3END_W-1:0] l4_body_end;
  wire [   EL_PRS_ST_W-1:0] l4_state;
  wire [               3:0] l4_doff;
  wire [              15:0] l4_udp_len;
  wire [              15:0] l4_udp_csum;
  wire [   EL_PRS_FR_W-1:0] l4_record;

  el_prs_l4 u_l4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ext_valid[EL_PRS_EXT_STAGES]),
      .in_beat     (ext_beat[EL_PRS_EXT_STAGES]),
      .in_state    (ext_state[EL_PRS_EXT_STAGES]),
      .out_valid   (l4_valid),
      .out_first   (l4_first),
      .out_last    (l4_last),
      .out_error   (l4_error),
      .out_data    (l4_data),
      .out_keep    (l4_keep),
      .out_index   (l4_index),
      .out_present (l4_present),
      .out_body_end(l4_body_end),
      .out_state   (l4_state),
      .out_doff    (l4_doff),
      .out_udp_len (l4_udp_len),
      .out_udp_csum(l4_udp_csum),
      .out_record  (l4_record)
  );

  // ==========================================================================
  // Checksums and class
  // ==========================================================================
  wire cs_valid;
  wire cs_ip_ok;
  wire cs_l4_ok;

  el_prs_csum u_csum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(l4_valid),
      .in_first(l4_first),
      .in_last(l4_last),
      .in_data(l4_data),
      .in_keep(l4_keep),
      .in_index(l4_index),
      .in_ip4(l4_state[EL_PRS_ST_L2_DONE] && l4_state[EL_PRS_ST_IP4]),
      .in_ip(l4_state[EL_PRS_ST_L2_DONE] && (l4_state[EL_PRS_ST_IP4] || l4_state[EL_PRS_ST_IP6])),
      .in_l3off(l4_state[EL_PRS_ST_L3OFF_LSB+:EL_PRS_L3OFF_W]),
      .in_v4_end(l4_state[EL_PRS_ST_V4END_LSB+:EL_PRS_HOFF_W]),
      .in_present(l4_present),
      .in_nxt_off(l4_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W]),
      .in_body_end(l4_body_end),
      .in_proto(l4_state[EL_PRS_ST_NXTTYP_LSB+:8]),
      .in_daddr(l4_record[EL_PRS_FR_DADDR_LSB+:128]),
      .out_valid(cs_valid),
      .out_ip_ok(cs_ip_ok),
      .out_l4_ok(cs_l4_ok)
  );

  wire                   cl_valid;
  wire [EL_PRS_RS_W-1:0] cl_result;

  el_prs_class u_class (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (l4_valid && l4_last),
      .in_error   (l4_error),
      .in_state   (l4_state),
      .in_doff    (l4_doff),
      .in_udp_len (l4_udp_len),
      .in_udp_csum(l4_udp_csum),
      .in_body_end(l4_body_end[EL_PRS_HOFF_W-1:0]),
      .csum_valid (cs_valid),
      .csum_ip_ok (cs_ip_ok),
      .csum_l4_ok (cs_l4_ok),
      .out_valid  (cl_valid),
      .out_result (cl_result)
  );

  // ==========================================================================
  // Frame queues
  // ==========================================================================
  wire                             rec_valid;
  wire [          EL_PRS_FR_W-1:0] rec_data;
  wire                             res_valid;
  wire [          EL_PRS_RS_W-1:0] res_data;
  wire                             id_valid;
  wire [          EL_PKT_ID_W-1:0] id_data;

  // The frame limit keeps these queues from filling; the bound checker
  // asserts it on their input ready and count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             rec_in_ready;
  wire [EL_PRS_FRAMES_COUNT_W-1:0] rec_count;
  wire                             res_in_ready;
  wire [EL_PRS_FRAMES_COUNT_W-1:0] res_count;
  wire                             id_in_ready;
  wire [EL_PRS_FRAMES_COUNT_W-1:0] id_count;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo_sram #(
      .WIDTH(EL_PRS_FR_W),
      .DEPTH(EL_PRS_FRAMES)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (l4_valid && l4_last),
      .in_ready (rec_in_ready),
      .in_data  (l4_record),
      .out_valid(rec_valid),
      .out_ready(prs_join),
      .out_data (rec_data),
      .count    (rec_count)
  );

  el_fifo #(
      .WIDTH(EL_PRS_RS_W),
      .DEPTH(EL_PRS_FRAMES)
  ) u_result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cl_valid),
      .in_ready (res_in_ready),
      .in_data  (cl_result),
      .out_valid(res_valid),
      .out_ready(prs_join),
      .out_data (res_data),
      .count    (res_count)
  );

  el_fifo #(
      .WIDTH(EL_PKT_ID_W),
      .DEPTH(EL_PRS_FRAMES)
  ) u_id_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pbuf_id_valid),
      .in_ready (id_in_ready),
      .in_data  (pbuf_id),
      .out_valid(id_valid),
      .out_ready(prs_join),
      .out_data (id_data),
      .count    (id_count)
  );

  // ==========================================================================
  // Join and routing
  // ==========================================================================
  wire [EL_PRS_KIND_W-1:0] prs_kind = res_data[EL_PRS_RS_KIND_LSB+:EL_PRS_KIND_W];
  wire [EL_PRS_WHY_W-1:0] prs_why = res_data[EL_PRS_RS_WHY_LSB+:EL_PRS_WHY_W];
  wire prs_flow = (prs_kind == EL_PRS_KIND_FLOW);
  // The buffer keeps at most 2,048 bytes of a frame, so a longer one is
  // dropped whatever the error policy says.
  wire prs_oversize = (rec_data[EL_PRS_FR_LEN_LSB+:EL_LEN_W] > EL_MAX_FRAME[EL_LEN_W-1:0]);
  wire prs_forward = ((prs_kind == EL_PRS_KIND_UNINSP) || cfg_parse_err_fwd) && !prs_oversize;
  wire prs_error = (prs_kind == EL_PRS_KIND_ERROR);
  wire desc_in_ready;
  wire verdict_in_ready;

  assign prs_join = rec_valid && res_valid && id_valid &&
      (prs_flow ? desc_in_ready : verdict_in_ready);

  reg [EL_PRS_DESC_W-1:0] prs_desc;

  always @(*) begin
    prs_desc = {EL_PRS_DESC_W{1'b0}};
    prs_desc[EL_PRS_PKT_ID_LSB+:EL_PKT_ID_W] = id_data;
    prs_desc[EL_PRS_LEN_LSB+:EL_LEN_W] = rec_data[EL_PRS_FR_LEN_LSB+:EL_LEN_W];
    prs_desc[EL_PRS_PORT_LSB+:EL_PORT_W] = rec_data[EL_PRS_FR_PORT_LSB+:EL_PORT_W];
    prs_desc[EL_PRS_UDP_LSB] = rec_data[EL_PRS_FR_UDP];
    prs_desc[EL_PRS_V6_LSB] = rec_data[EL_PRS_FR_V6];
    prs_desc[EL_PRS_SADDR_LSB+:128] = rec_data[EL_PRS_FR_SADDR_LSB+:128];
    prs_desc[EL_PRS_DADDR_LSB+:128] = rec_data[EL_PRS_FR_DADDR_LSB+:128];
    prs_desc[EL_PRS_SPORT_LSB+:16] = rec_data[EL_PRS_FR_SPORT_LSB+:16];
    prs_desc[EL_PRS_DPORT_LSB+:16] = rec_data[EL_PRS_FR_DPORT_LSB+:16];
    prs_desc[EL_PRS_POFF_LSB+:EL_OFF_W] = res_data[EL_PRS_RS_POFF_LSB+:EL_OFF_W];
    prs_desc[EL_PRS_PLEN_LSB+:EL_LEN_W] = res_data[EL_PRS_RS_PLEN_LSB+:EL_LEN_W];
    prs_desc[EL_PRS_SEQ_LSB+:32] = rec_data[EL_PRS_FR_SEQ_LSB+:32];
    prs_desc[EL_PRS_ACK_LSB+:32] = rec_data[EL_PRS_FR_ACK_LSB+:32];
    prs_desc[EL_PRS_FLAGS_LSB+:8] = rec_data[EL_PRS_FR_FLAGS_LSB+:8];
  end

  wire [1:0] desc_count;
  wire [1:0] verdict_count;
  wire [EL_PRS_VD_W-1:0] verdict_out;

  el_fifo #(
      .WIDTH(EL_PRS_DESC_W),
      .DEPTH(2)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prs_join && prs_flow),
      .in_ready (desc_in_ready),
      .in_data  (prs_desc),
      .out_valid(fkey_valid),
      .out_ready(fkey_ready),
      .out_data (fkey_desc),
      .count    (desc_count)
  );

  el_fifo #(
      .WIDTH(EL_PRS_VD_W),
      .DEPTH(2)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prs_join && !prs_flow),
      .in_ready (verdict_in_ready),
      .in_data  ({prs_forward ? EL_VERDICT_FWD : EL_VERDICT_DROP, id_data}),
      .out_valid(pbuf_vd_valid),
      .out_ready(pbuf_vd_ready),
      .out_data (verdict_out),
      .count    (verdict_count)
  );

  assign pbuf_vd_pkt     = verdict_out[0+:EL_PKT_ID_W];
  assign pbuf_vd_verdict = verdict_out[EL_PKT_ID_W+:EL_VERDICT_W];

  // ==========================================================================
  // Counters and idle
  // ==========================================================================
  reg [EL_PRS_CNT_W-1:0] prs_cnt_q;
  reg [    EL_LEN_W-1:0] prs_bytes_q;
  reg                    prs_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_cnt_q   <= {EL_PRS_CNT_W{1'b0}};
      prs_bytes_q <= {EL_LEN_W{1'b0}};
      prs_idle_q  <= 1'b0;
    end else begin
      prs_cnt_q[EL_PRS_CNT_RX] <= prs_join;
      prs_cnt_q[EL_PRS_CNT_MAC] <= prs_join && prs_error && (prs_why == EL_PRS_WHY_MAC);
      prs_cnt_q[EL_PRS_CNT_CSUM] <= prs_join && prs_error && (prs_why == EL_PRS_WHY_CSUM);
      prs_cnt_q[EL_PRS_CNT_MALF] <= prs_join && prs_error && (prs_why == EL_PRS_WHY_MALF);
      prs_cnt_q[EL_PRS_CNT_DISCARD] <= prs_discard_last;
      prs_cnt_q[EL_PRS_CNT_UNINSP] <= prs_join && !prs_flow && prs_forward;
      prs_bytes_q <= prs_join ? rec_data[EL_PRS_FR_LEN_LSB+:EL_LEN_W] : {EL_LEN_W{1'b0}};
      prs_idle_q <= (prs_outstanding_q == {EL_PRS_FRAMES_W{1'b0}}) && !prs_mid_q &&
          (prs_beat_count == 2'd0) && (desc_count == 2'd0) && (verdict_count == 2'd0);
    end
  end

  assign cnt_inc   = prs_cnt_q;
  assign cnt_bytes = prs_bytes_q;
  assign idle      = prs_idle_q;

endmodule
