// ============================================================================
// el_prs_l4.v : parser TCP/UDP stage and checksum lane masks
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_l4 (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      in_valid,
    input  wire [   EL_PRS_BT_W-1:0] in_beat,
    input  wire [   EL_PRS_ST_W-1:0] in_state,
    output wire                      out_valid,
    output wire                      out_first,
    output wire                      out_last,
    output wire                      out_error,
    output wire [EL_AXIS_DATA_W-1:0] out_data,
    output wire [EL_AXIS_KEEP_W-1:0] out_keep,
    output wire [EL_PRS_INDEX_W-1:0] out_index,
    output wire                      out_present,
    output wire [EL_PRS_L3END_W-1:0] out_body_end,
    output wire [   EL_PRS_ST_W-1:0] out_state,
    output wire [               3:0] out_doff,
    output wire [              15:0] out_udp_len,
    output wire [              15:0] out_udp_csum,
    output wire [   EL_PRS_FR_W-1:0] out_record
);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  wire [EL_AXIS_DATA_W-1:0] l4_data = in_beat[EL_PRS_BT_DATA_LSB+:EL_AXIS_DATA_W];
  wire [EL_AXIS_KEEP_W-1:0] l4_keep = in_beat[EL_PRS_BT_KEEP_LSB+:EL_AXIS_KEEP_W];
  wire l4_first = in_beat[EL_PRS_BT_FIRST];
  wire [EL_PRS_INDEX_W-1:0] l4_index = in_beat[EL_PRS_BT_INDEX_LSB+:EL_PRS_INDEX_W];
  wire [EL_PORT_W-1:0] l4_beat_port = in_beat[EL_PRS_BT_PORT_LSB+:EL_PORT_W];

  wire l4_is4 = in_state[EL_PRS_ST_IP4];
  wire l4_is6 = in_state[EL_PRS_ST_IP6];
  wire l4_ip = in_state[EL_PRS_ST_L2_DONE] && (l4_is4 || l4_is6);
  wire [EL_PRS_L3OFF_W-1:0] l4_l3off = in_state[EL_PRS_ST_L3OFF_LSB+:EL_PRS_L3OFF_W];
  wire [EL_PRS_L3END_W-1:0] l4_l3_end = in_state[EL_PRS_ST_L3END_LSB+:EL_PRS_L3END_W];
  wire l4_nxt_valid = in_state[EL_PRS_ST_NXT_VALID];
  wire [EL_PRS_HOFF_W-1:0] l4_nxt_off = in_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W];
  wire [7:0] l4_nxt_type = in_state[EL_PRS_ST_NXTTYP_LSB+:8];

  wire l4_rt_valid = in_state[EL_PRS_ST_RT_VALID];
  wire [EL_PRS_HOFF_W-1:0] l4_rt_off = in_state[EL_PRS_ST_RTOFF_LSB+:EL_PRS_HOFF_W];

  wire l4_udp = (l4_nxt_type == EL_PROTO_UDP);
  wire l4_tcp = (l4_nxt_type == EL_PROTO_TCP);
  wire l4_present = l4_nxt_valid && (l4_tcp || l4_udp) && !l4_nxt_off[EL_PRS_HOFF_W-1];

  // ==========================================================================
  // Transport header capture
  // ==========================================================================
  wire [EL_AXIS_DATA_W-1:0] l4_rotated;
  wire [EL_AXIS_DATA_W-1:0] l4_rotated_ip;
  wire [EL_AXIS_DATA_W-1:0] l4_rotated_rt;

  el_prs_rot u_rot_l4 (
      .in_data (l4_data),
      .quad    (l4_nxt_off[3:2]),
      .out_data(l4_rotated)
  );

  el_prs_rot u_rot_ip (
      .in_data (l4_data),
      .quad    (l4_l3off[3:2]),
      .out_data(l4_rotated_ip)
  );

  el_prs_rot u_rot_rt (
      .in_data (l4_data),
      .quad    (l4_rt_off[3:2]),
      .out_data(l4_rotated_rt)
  );

  wire    [EL_PRS_INDEX_W-1:0] l4_distance = l4_index - {1'b0, l4_nxt_off[10:4]};
  wire    [EL_PRS_INDEX_W-1:0] l4_distance_ip = l4_index - {7'd0, l4_l3off[4]};
  wire    [               5:0] l4_start_lane = {2'd0, l4_nxt_off[3:0]};
  wire    [               5:0] l4_start_lane_ip = {2'd0, l4_l3off[3:0]};
  wire    [EL_PRS_INDEX_W-1:0] l4_distance_rt = l4_index - {1'b0, l4_rt_off[10:4]};
  wire    [               5:0] l4_start_lane_rt = {2'd0, l4_rt_off[3:0]};
  wire                         l4_rt_take = l4_rt_valid && !l4_rt_off[EL_PRS_HOFF_W-1];

  reg     [   EL_PRS_L4_W-1:0] l4_header_q;
  reg     [ EL_PRS_ADDR_W-1:0] l4_addr_q;
  reg     [     EL_PORT_W-1:0] l4_port_q;
  reg     [             127:0] l4_final_q;
  reg     [             127:0] l4_final;
  reg     [   EL_PRS_L4_W-1:0] l4_header;
  reg     [ EL_PRS_ADDR_W-1:0] l4_addr;
  integer                      hbyte;

  // Beat of a header byte, counted from the header's first beat
  function [EL_PRS_INDEX_W-1:0] beat_hop;
    input [5:0] lane_sum;
    begin
      beat_hop = (lane_sum >= 6'd48) ? 8'd3 : (lane_sum >= 6'd32) ? 8'd2 :
                 (lane_sum >= 6'd16) ? 8'd1 : 8'd0;
    end
  endfunction

  always @(*) begin
    l4_header = l4_first ? {EL_PRS_L4_W{1'b0}} : l4_header_q;
    for (hbyte = 0; hbyte < EL_PRS_L4_BYTES; hbyte = hbyte + 1) begin
      if (l4_present && (l4_distance == beat_hop(l4_start_lane + hbyte[5:0]))) begin
        l4_header[hbyte*8+:8] = l4_rotated[hbyte*8+:8];
      end
    end

    l4_addr = l4_first ? {EL_PRS_ADDR_W{1'b0}} : l4_addr_q;
    for (hbyte = 0; hbyte < EL_PRS_ADDR_BYTES; hbyte = hbyte + 1) begin
      if (l4_ip && (l4_distance_ip == beat_hop(
              l4_start_lane_ip + hbyte[5:0] + EL_PRS_ADDR_FIRST[5:0]
          ))) begin
        l4_addr[hbyte*8+:8] = l4_rotated_ip[((hbyte+EL_PRS_ADDR_FIRST)%16)*8+:8];
      end
    end

    // final destination of a routing header, in header byte order
    l4_final = l4_first ? 128'd0 : l4_final_q;
    for (hbyte = 0; hbyte < 16; hbyte = hbyte + 1) begin
      if (l4_rt_take && (l4_distance_rt == beat_hop(l4_start_lane_rt + hbyte[5:0]))) begin
        l4_final[hbyte*8+:8] = l4_rotated_rt[hbyte*8+:8];
      end
    end
  end

  wire [EL_PORT_W-1:0] l4_port = l4_first ? l4_beat_port : l4_port_q;

  always @(posedge clk) begin
    if (in_valid) begin
      l4_header_q <= l4_header;
      l4_addr_q   <= l4_addr;
      l4_final_q  <= l4_final;
      l4_port_q   <= l4_port;
    end
  end

  // ==========================================================================
  // Transport body end
  // ==========================================================================
  // UDP ends at its own length once that field is seen, TCP at the IP end
  reg l4_udp_len_seen_q;
  wire [5:0] l4_len_lane = l4_start_lane + 6'd5;
  wire l4_udp_len_now = l4_present && (l4_distance == beat_hop(l4_len_lane));
  wire l4_udp_len_seen = (!l4_first && l4_udp_len_seen_q) || l4_udp_len_now;
  wire [15:0] l4_udp_len = {l4_header[4*8+:8], l4_header[5*8+:8]};
  wire [EL_PRS_L3END_W-1:0] l4_body_end = (l4_udp && l4_udp_len_seen) ?
      {5'd0, l4_nxt_off} + {1'b0, l4_udp_len} : l4_l3_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l4_udp_len_seen_q <= 1'b0;
    end else if (in_valid) begin
      l4_udp_len_seen_q <= l4_udp_len_seen;
    end
  end

  // ==========================================================================
  // Frame record
  // ==========================================================================
  reg [EL_PRS_FR_W-1:0] l4_record;
  reg [127:0] l4_saddr;
  reg [127:0] l4_daddr;
  integer abyte;

  always @(*) begin
    l4_saddr = 128'd0;
    l4_daddr = 128'd0;
    if (l4_is6) begin
      for (abyte = 0; abyte < 16; abyte = abyte + 1) begin
        l4_saddr[(15-abyte)*8+:8] = l4_addr[abyte*8+:8];
        l4_daddr[(15-abyte)*8+:8] = l4_rt_valid ? l4_final[abyte*8+:8] : l4_addr[(abyte+16)*8+:8];
      end
    end else begin
      for (abyte = 0; abyte < 4; abyte = abyte + 1) begin
        l4_saddr[(3-abyte)*8+:8] = l4_addr[(abyte+4)*8+:8];
        l4_daddr[(3-abyte)*8+:8] = l4_addr[(abyte+8)*8+:8];
      end
    end

    l4_record                           = {EL_PRS_FR_W{1'b0}};
    l4_record[EL_PRS_FR_SADDR_LSB+:128] = l4_saddr;
    l4_record[EL_PRS_FR_DADDR_LSB+:128] = l4_daddr;
    l4_record[EL_PRS_FR_SPORT_LSB+:16]  = {l4_header[0*8+:8], l4_header[1*8+:8]};
    l4_record[EL_PRS_FR_DPORT_LSB+:16]  = {l4_header[2*8+:8], l4_header[3*8+:8]};
    if (!l4_udp) begin
      l4_record[EL_PRS_FR_SEQ_LSB+:32] = {
        l4_header[4*8+:8], l4_header[5*8+:8], l4_header[6*8+:8], l4_header[7*8+:8]
      };
      l4_record[EL_PRS_FR_ACK_LSB+:32] = {
        l4_header[8*8+:8], l4_header[9*8+:8], l4_header[10*8+:8], l4_header[11*8+:8]
      };
      l4_record[EL_PRS_FR_FLAGS_LSB+:8] = l4_header[13*8+:8];
    end
    l4_record[EL_PRS_FR_LEN_LSB+:EL_LEN_W]   = in_state[EL_PRS_ST_LEN_LSB+:EL_LEN_W];
    l4_record[EL_PRS_FR_PORT_LSB+:EL_PORT_W] = l4_port;
    l4_record[EL_PRS_FR_UDP]                 = l4_udp;
    l4_record[EL_PRS_FR_V6]                  = l4_is6;
  end

  // ==========================================================================
  // Stage output
  // ==========================================================================
  reg                      l4_valid_s1;
  reg                      l4_first_s1;
  reg                      l4_last_s1;
  reg                      l4_error_s1;
  reg [EL_AXIS_DATA_W-1:0] l4_data_s1;
  reg [EL_AXIS_KEEP_W-1:0] l4_keep_s1;
  reg [EL_PRS_INDEX_W-1:0] l4_index_s1;
  reg                      l4_present_s1;
  reg [EL_PRS_L3END_W-1:0] l4_body_end_s1;
  reg [   EL_PRS_ST_W-1:0] l4_state_s1;
  reg [               3:0] l4_doff_s1;
  reg [              15:0] l4_udp_len_s1;
  reg [              15:0] l4_udp_csum_s1;
  reg [   EL_PRS_FR_W-1:0] l4_record_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l4_valid_s1 <= 1'b0;
    end else begin
      l4_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      l4_first_s1   <= l4_first;
      l4_last_s1    <= in_beat[EL_PRS_BT_LAST];
      l4_error_s1   <= in_beat[EL_PRS_BT_ERR];
      l4_data_s1    <= l4_data;
      l4_keep_s1    <= l4_keep;
      l4_index_s1   <= l4_index;
      l4_present_s1 <= l4_present;
      l4_body_end_s1 <= l4_body_end;
      l4_state_s1   <= in_state;
      l4_doff_s1    <= l4_header[12*8+4+:4];
      l4_udp_len_s1 <= l4_udp_len;
      l4_udp_csum_s1 <= {l4_header[6*8+:8], l4_header[7*8+:8]};
      l4_record_s1  <= l4_record;
    end
  end

  assign out_valid    = l4_valid_s1;
  assign out_first    = l4_first_s1;
  assign out_last     = l4_last_s1;
  assign out_error    = l4_error_s1;
  assign out_data     = l4_data_s1;
  assign out_keep     = l4_keep_s1;
  assign out_index    = l4_index_s1;
  assign out_present  = l4_present_s1;
  assign out_body_end = l4_body_end_s1;
  assign out_state    = l4_state_s1;
  assign out_doff     = l4_doff_s1;
  assign out_udp_len  = l4_udp_len_s1;
  assign out_udp_csum = l4_udp_csum_s1;
  assign out_record   = l4_record_s1;

endmodule
