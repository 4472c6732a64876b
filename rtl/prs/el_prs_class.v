// ============================================================================
// el_prs_class.v : parser frame classification and payload bounds
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_class (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     in_valid,
    input  wire                     in_error,
    input  wire [  EL_PRS_ST_W-1:0] in_state,
    input  wire [              3:0] in_doff,
    input  wire [             15:0] in_udp_len,
    input  wire [             15:0] in_udp_csum,
    input  wire [EL_PRS_HOFF_W-1:0] in_body_end,
    input  wire                     csum_valid,
    input  wire                     csum_ip_ok,
    input  wire                     csum_l4_ok,
    output wire                     out_valid,
    output wire [  EL_PRS_RS_W-1:0] out_result
);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  wire [EL_LEN_W-1:0] cl_length = in_state[EL_PRS_ST_LEN_LSB+:EL_LEN_W];
  wire cl_is4 = in_state[EL_PRS_ST_IP4];
  wire cl_is6 = in_state[EL_PRS_ST_IP6];
  wire [EL_PRS_L3OFF_W-1:0] cl_l3off = in_state[EL_PRS_ST_L3OFF_LSB+:EL_PRS_L3OFF_W];
  wire [EL_PRS_L3END_W-1:0] cl_l3_end = in_state[EL_PRS_ST_L3END_LSB+:EL_PRS_L3END_W];
  wire [EL_PRS_HOFF_W-1:0] cl_nxt_off = in_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W];
  wire [7:0] cl_nxt_type = in_state[EL_PRS_ST_NXTTYP_LSB+:8];

  wire [3:0] cl_doff = in_doff;
  wire [15:0] cl_udp_len = in_udp_len;
  wire [15:0] cl_udp_csum = in_udp_csum;

  // ==========================================================================
  // Bounds checks
  // ==========================================================================
  wire [EL_PRS_L3END_W-1:0] cl_length_wide = {5'd0, cl_length};
  wire [EL_PRS_L3END_W-1:0] cl_nxt_wide = {5'd0, cl_nxt_off};
  wire [EL_PRS_L3END_W-1:0] cl_l3_min = {12'd0, cl_l3off} + (cl_is4 ? 17'd20 : 17'd40);
  wire [EL_PRS_L3END_W-1:0] cl_tcp_end = cl_nxt_wide + {11'd0, cl_doff, 2'd0};
  wire [EL_PRS_L3END_W-1:0] cl_udp_end = cl_nxt_wide + 17'd8;
  wire [EL_PRS_L3END_W-1:0] cl_l4_room = cl_l3_end - cl_nxt_wide;
  wire cl_udp = (cl_nxt_type == EL_PROTO_UDP);
  wire cl_tcp = (cl_nxt_type == EL_PROTO_TCP);
  wire [EL_PRS_HOFF_W-1:0] cl_payload_off = cl_nxt_off + (cl_udp ? 12'd8 : {6'd0, cl_doff, 2'd0});

  reg cl_mac_s1;
  reg cl_frame_bad_s1;
  reg cl_ip_s1;
  reg cl_is4_s1;
  reg cl_l3_bad_s1;
  reg cl_frag_s1;
  reg cl_chain_bad_s1;
  reg cl_tcp_s1;
  reg cl_udp_s1;
  reg cl_l4_bad_s1;
  reg cl_udp_zero_s1;
  reg [EL_PRS_HOFF_W-1:0] cl_payload_off_s1;
  reg [EL_PRS_HOFF_W-1:0] cl_body_end_s1;
  reg cl_valid_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      cl_mac_s1 <= in_error;
      cl_frame_bad_s1 <= in_state[EL_PRS_ST_OVER] || !in_state[EL_PRS_ST_L2_DONE] ||
          (cl_length < {7'd0, cl_l3off});
      cl_ip_s1 <= cl_is4 || cl_is6;
      cl_is4_s1 <= cl_is4;
      cl_l3_bad_s1 <= in_state[EL_PRS_ST_L3_BAD] || (cl_length_wide < cl_l3_min) ||
          (cl_l3_end > cl_length_wide);
      cl_frag_s1 <= in_state[EL_PRS_ST_FRAG] || (cl_is6 && (cl_nxt_type == EL_PRS_NH_FRAG));
      cl_chain_bad_s1 <= (cl_is6 && ((cl_nxt_type == EL_PRS_NH_HOP) ||
                                     (cl_nxt_type == EL_PRS_NH_ROUTE) ||
                                     (cl_nxt_type == EL_PRS_NH_DEST))) ||
          !in_state[EL_PRS_ST_NXT_VALID] || (cl_nxt_wide > cl_l3_end) ||
          in_state[EL_PRS_ST_RT_BAD];
      cl_tcp_s1 <= cl_tcp;
      cl_udp_s1 <= cl_udp;
      cl_l4_bad_s1 <= cl_tcp ? ((cl_doff < 4'd5) || (cl_tcp_end > cl_l3_end)) :
          ((cl_udp_end > cl_l3_end) || (cl_udp_len < 16'd8) || ({1'b0, cl_udp_len} > cl_l4_room));
      cl_udp_zero_s1 <= (cl_udp_csum == 16'd0);
      cl_payload_off_s1 <= cl_payload_off;
      cl_body_end_s1 <= in_body_end;
    end
  end

  // ==========================================================================
  // Class before checksums
  // ==========================================================================
  reg [EL_PRS_KIND_W-1:0] cl_kind;
  reg [ EL_PRS_WHY_W-1:0] cl_why;
  reg                     cl_need_ip;
  reg                     cl_need_l4;

  always @(*) begin
    cl_kind    = EL_PRS_KIND_FLOW;
    cl_why     = EL_PRS_WHY_NONE;
    cl_need_ip = 1'b0;
    cl_need_l4 = 1'b0;
    if (cl_mac_s1) begin
      cl_kind = EL_PRS_KIND_ERROR;
      cl_why  = EL_PRS_WHY_MAC;
    end else if (cl_frame_bad_s1) begin
      cl_kind = EL_PRS_KIND_ERROR;
      cl_why  = EL_PRS_WHY_MALF;
    end else if (!cl_ip_s1) begin
      cl_kind = EL_PRS_KIND_UNINSP;
    end else if (cl_l3_bad_s1) begin
      cl_kind = EL_PRS_KIND_ERROR;
      cl_why  = EL_PRS_WHY_MALF;
    end else if (cl_chain_bad_s1) begin
      cl_kind = EL_PRS_KIND_ERROR;
      cl_why  = EL_PRS_WHY_MALF;
    end else if (cl_frag_s1) begin
      cl_kind    = EL_PRS_KIND_UNINSP;
      cl_need_ip = cl_is4_s1;
    end else if (!cl_tcp_s1 && !cl_udp_s1) begin
      cl_kind    = EL_PRS_KIND_UNINSP;
      cl_need_ip = cl_is4_s1;
    end else if (cl_l4_bad_s1) begin
      cl_kind = EL_PRS_KIND_ERROR;
      cl_why  = EL_PRS_WHY_MALF;
    end else begin
      // A zero UDP checksum over IPv4 means none
      cl_need_ip = cl_is4_s1;
      cl_need_l4 = !(cl_udp_s1 && cl_udp_zero_s1 && cl_is4_s1);
    end
  end

  wire [     EL_LEN_W-1:0] cl_payload_len = cl_body_end_s1 - cl_payload_off_s1;

  reg  [EL_PRS_HOLD_W-1:0] cl_hold_s2;
  reg                      cl_valid_s2;

  always @(posedge clk) begin
    if (cl_valid_s1) begin
      cl_hold_s2 <= {
        cl_payload_len, cl_payload_off_s1[EL_OFF_W-1:0], cl_need_l4, cl_need_ip, cl_why, cl_kind
      };
    end
  end

  // ==========================================================================
  // Alignment with the checksum pipeline
  // ==========================================================================
  reg     [EL_PRS_HOLD_W-1:0] cl_hold_delay [0:EL_PRS_CLASS_DELAY-1];
  reg                         cl_valid_delay[0:EL_PRS_CLASS_DELAY-1];
  integer                     step;

  always @(posedge clk) begin
    cl_hold_delay[0] <= cl_hold_s2;
    for (step = 1; step < EL_PRS_CLASS_DELAY; step = step + 1) begin
      cl_hold_delay[step] <= cl_hold_delay[step-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_valid_s1 <= 1'b0;
      cl_valid_s2 <= 1'b0;
      for (step = 0; step < EL_PRS_CLASS_DELAY; step = step + 1) begin
        cl_valid_delay[step] <= 1'b0;
      end
    end else begin
      cl_valid_s1 <= in_valid;
      cl_valid_s2 <= cl_valid_s1;
      cl_valid_delay[0] <= cl_valid_s2;
      for (step = 1; step < EL_PRS_CLASS_DELAY; step = step + 1) begin
        cl_valid_delay[step] <= cl_valid_delay[step-1];
      end
    end
  end

  // ==========================================================================
  // Final outcome
  // ==========================================================================
  wire [EL_PRS_HOLD_W-1:0] cl_hold = cl_hold_delay[EL_PRS_CLASS_DELAY-1];
  wire [EL_PRS_KIND_W-1:0] cl_hold_kind = cl_hold[0+:EL_PRS_KIND_W];
  wire [EL_PRS_WHY_W-1:0] cl_hold_why = cl_hold[EL_PRS_KIND_W+:EL_PRS_WHY_W];
  wire cl_hold_need_ip = cl_hold[EL_PRS_KIND_W+EL_PRS_WHY_W];
  wire cl_hold_need_l4 = cl_hold[EL_PRS_KIND_W+EL_PRS_WHY_W+1];
  wire [EL_OFF_W-1:0] cl_hold_poff = cl_hold[EL_PRS_KIND_W+EL_PRS_WHY_W+2+:EL_OFF_W];
  wire [EL_LEN_W-1:0] cl_hold_plen = cl_hold[EL_PRS_KIND_W+EL_PRS_WHY_W+2+EL_OFF_W+:EL_LEN_W];

  wire cl_csum_bad = (cl_hold_need_ip && !csum_ip_ok) || (cl_hold_need_l4 && !csum_l4_ok);
  wire cl_to_error = (cl_hold_kind != EL_PRS_KIND_ERROR) && cl_csum_bad;

  reg [EL_PRS_RS_W-1:0] cl_result;

  always @(*) begin
    cl_result = {EL_PRS_RS_W{1'b0}};
    cl_result[EL_PRS_RS_KIND_LSB+:EL_PRS_KIND_W] = cl_to_error ? EL_PRS_KIND_ERROR : cl_hold_kind;
    cl_result[EL_PRS_RS_WHY_LSB+:EL_PRS_WHY_W] = cl_to_error ? EL_PRS_WHY_CSUM : cl_hold_why;
    cl_result[EL_PRS_RS_POFF_LSB+:EL_OFF_W] = cl_hold_poff;
    cl_result[EL_PRS_RS_PLEN_LSB+:EL_LEN_W] = cl_hold_plen;
  end

  assign out_valid  = cl_valid_delay[EL_PRS_CLASS_DELAY-1] && csum_valid;
  assign out_result = cl_result;

endmodule
