// ============================================================================
// el_prs_ip.v : parser IPv4 and IPv6 fixed header stage
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_ip (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [EL_PRS_BT_W-1:0] in_beat,
    input  wire [EL_PRS_ST_W-1:0] in_state,
    output wire                   out_valid,
    output wire [EL_PRS_BT_W-1:0] out_beat,
    output wire [EL_PRS_ST_W-1:0] out_state
);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  wire [EL_AXIS_DATA_W-1:0] ip_data = in_beat[EL_PRS_BT_DATA_LSB+:EL_AXIS_DATA_W];
  wire ip_first = in_beat[EL_PRS_BT_FIRST];
  wire [EL_PRS_INDEX_W-1:0] ip_index = in_beat[EL_PRS_BT_INDEX_LSB+:EL_PRS_INDEX_W];
  wire ip_is4 = in_state[EL_PRS_ST_IP4];
  wire ip_is6 = in_state[EL_PRS_ST_IP6];
  wire [EL_PRS_L3OFF_W-1:0] ip_l3off = in_state[EL_PRS_ST_L3OFF_LSB+:EL_PRS_L3OFF_W];
  wire ip_active = in_state[EL_PRS_ST_L2_DONE] && (ip_is4 || ip_is6);

  // ==========================================================================
  // Header byte capture
  // ==========================================================================
  wire [EL_AXIS_DATA_W-1:0] ip_rotated;

  el_prs_rot u_rot (
      .in_data (ip_data),
      .quad    (ip_l3off[3:2]),
      .out_data(ip_rotated)
  );

  wire    [ EL_PRS_INDEX_W-1:0] ip_distance = ip_index - {7'd0, ip_l3off[4]};
  wire    [                4:0] ip_start_lane = {1'b0, ip_l3off[3:0]};

  reg     [    EL_PRS_L3_W-1:0] ip_hdr_q;
  reg                           ip_seen_first_q;
  reg                           ip_seen_last_q;
  reg     [    EL_PRS_L3_W-1:0] ip_hdr;
  reg     [EL_PRS_L3_BYTES-1:0] ip_capture;
  integer                       hbyte;

  always @(*) begin
    ip_hdr = ip_first ? {EL_PRS_L3_W{1'b0}} : ip_hdr_q;
    for (hbyte = 0; hbyte < EL_PRS_L3_BYTES; hbyte = hbyte + 1) begin
      if (ip_start_lane + hbyte[4:0] >= 5'd16) begin
        ip_capture[hbyte] = ip_active && (ip_distance == 8'd1);
      end else begin
        ip_capture[hbyte] = ip_active && (ip_distance == 8'd0);
      end
      if (ip_capture[hbyte]) begin
        ip_hdr[hbyte*8+:8] = ip_rotated[hbyte*8+:8];
      end
    end
  end

  wire ip_seen_first = (!ip_first && ip_seen_first_q) || ip_capture[0];
  wire ip_seen_last = (!ip_first && ip_seen_last_q) || ip_capture[EL_PRS_L3_LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_seen_first_q <= 1'b0;
      ip_seen_last_q  <= 1'b0;
    end else if (in_valid) begin
      ip_seen_first_q <= ip_seen_first;
      ip_seen_last_q  <= ip_seen_last;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ip_hdr_q <= ip_hdr;
    end
  end

  // ==========================================================================
  // Header fields
  // ==========================================================================
  wire [3:0] ip_version = ip_hdr[7:4];
  wire [3:0] ip_ihl = ip_hdr[3:0];
  wire [15:0] ip_total = {ip_hdr[2*8+:8], ip_hdr[3*8+:8]};
  wire [15:0] ip_payload = {ip_hdr[4*8+:8], ip_hdr[5*8+:8]};
  wire [13:0] ip_fragment = {ip_hdr[6*8+:6], ip_hdr[7*8+:8]};
  wire [7:0] ip_next6 = ip_hdr[6*8+:8];
  wire [7:0] ip_proto = ip_hdr[9*8+:8];

  wire [EL_PRS_HOFF_W-1:0] ip_l3off_wide = {7'd0, ip_l3off};
  wire [EL_PRS_HOFF_W-1:0] ip_v4_len = {6'd0, ip_ihl, 2'd0};
  wire [EL_PRS_HOFF_W-1:0] ip_v4_end =
      (ip_is4 && ip_seen_first) ? ip_l3off_wide + ip_v4_len : ip_l3off_wide;
  wire [EL_PRS_L3END_W-1:0] ip_l3_body = ip_is4 ? {1'b0, ip_total} : {1'b0, ip_payload} + 17'd40;
  wire [EL_PRS_L3END_W-1:0] ip_l3_end =
      ip_seen_last ? {12'd0, ip_l3off} + ip_l3_body : {12'd0, ip_l3off};

  wire ip_v4_bad = (ip_version != 4'd4) || (ip_ihl < 4'd5) || (ip_total < {10'd0, ip_ihl, 2'd0});
  wire ip_v6_bad = (ip_version != 4'd6);
  wire ip_bad = ip_seen_last && (ip_is4 ? ip_v4_bad : ip_v6_bad);
  wire ip_frag = ip_seen_last && ip_is4 && (ip_fragment[13] || (ip_fragment[12:0] != 13'd0));

  wire ip_nxt_valid = ip_active && ip_seen_last;
  wire [EL_PRS_HOFF_W-1:0] ip_nxt_off =
      !ip_nxt_valid ? EL_PRS_OFF_BEYOND : ip_is4 ? ip_v4_end : ip_l3off_wide + EL_PRS_IP6_FIXED;
  wire [7:0] ip_nxt_type = ip_is4 ? ip_proto : ip_next6;

  // ==========================================================================
  // Stage output
  // ==========================================================================
  reg ip_valid_s1;
  reg [EL_PRS_BT_W-1:0] ip_beat_s1;
  reg [EL_PRS_ST_W-1:0] ip_state_s1;
  reg [EL_PRS_ST_W-1:0] ip_state;

  always @(*) begin
    ip_state                                      = in_state;
    ip_state[EL_PRS_ST_L3_BAD]                    = ip_bad;
    ip_state[EL_PRS_ST_FRAG]                      = ip_frag;
    ip_state[EL_PRS_ST_V4END_LSB+:EL_PRS_HOFF_W]  = ip_v4_end;
    ip_state[EL_PRS_ST_L3END_LSB+:EL_PRS_L3END_W] = ip_l3_end;
    ip_state[EL_PRS_ST_NXT_VALID]                 = ip_nxt_valid;
    ip_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W] = ip_nxt_off;
    ip_state[EL_PRS_ST_NXTTYP_LSB+:8]             = ip_nxt_type;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_valid_s1 <= 1'b0;
    end else begin
      ip_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ip_beat_s1  <= in_beat;
      ip_state_s1 <= ip_state;
    end
  end

  assign out_valid = ip_valid_s1;
  assign out_beat  = ip_beat_s1;
  assign out_state = ip_state_s1;

endmodule
