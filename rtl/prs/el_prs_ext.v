// ============================================================================
// el_prs_ext.v : parser IPv6 extension header stage
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_ext (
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
  wire ext_first = in_beat[EL_PRS_BT_FIRST];
  wire [EL_PRS_INDEX_W-1:0] ext_index = in_beat[EL_PRS_BT_INDEX_LSB+:EL_PRS_INDEX_W];
  wire ext_ip6 = in_state[EL_PRS_ST_IP6];
  wire ext_nxt_valid = in_state[EL_PRS_ST_NXT_VALID];
  wire [EL_PRS_HOFF_W-1:0] ext_nxt_off = in_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W];
  wire [7:0] ext_nxt_type = in_state[EL_PRS_ST_NXTTYP_LSB+:8];

  // IPv4 protocols 0, 43 and 60 share the numbers but are not walked
  wire ext_skippable = (ext_nxt_type == EL_PRS_NH_HOP) ||
                       (ext_nxt_type == EL_PRS_NH_ROUTE) ||
                       (ext_nxt_type == EL_PRS_NH_DEST);
  wire ext_here = ext_nxt_valid && ext_ip6 && ext_skippable && !ext_nxt_off[EL_PRS_HOFF_W-1] &&
                  (ext_index == {1'b0, ext_nxt_off[10:4]});

  // ==========================================================================
  // Next header and length
  // ==========================================================================
  reg [15:0] ext_pair;

  always @(*) begin
    case (ext_nxt_off[3:2])
      2'd0:    ext_pair = in_beat[EL_PRS_BT_DATA_LSB+2*8+:16];
      2'd1:    ext_pair = in_beat[EL_PRS_BT_DATA_LSB+6*8+:16];
      2'd2:    ext_pair = in_beat[EL_PRS_BT_DATA_LSB+10*8+:16];
      default: ext_pair = in_beat[EL_PRS_BT_DATA_LSB+14*8+:16];
    endcase
  end

  wire [7:0] ext_next = ext_pair[7:0];
  wire [7:0] ext_units = ext_pair[15:8];
  wire [EL_PRS_HOFF_W-1:0] ext_size = {({1'b0, ext_units} + 9'd1), 3'd0};
  wire [EL_PRS_HOFF_W-1:0] ext_after = ext_nxt_off + ext_size;

  reg ext_done_q;
  reg [EL_PRS_HOFF_W-1:0] ext_off_q;
  reg [7:0] ext_type_q;

  // ==========================================================================
  // Routing header
  // ==========================================================================
  // Routing type and segments left (header bytes 2 and 3) of a header that
  // starts in lane 14 arrive with the next beat.
  wire ext_route = ext_nxt_valid && ext_ip6 &&
                   (ext_nxt_type == EL_PRS_NH_ROUTE) && !ext_nxt_off[EL_PRS_HOFF_W-1];
  wire [EL_PRS_INDEX_W-1:0] ext_rt_index = {1'b0, ext_nxt_off[10:4]} +
                                           {{(EL_PRS_INDEX_W - 1) {1'b0}}, &ext_nxt_off[3:2]};
  wire ext_rt_now = ext_route && (ext_index == ext_rt_index);

  reg [15:0] ext_rt_pair;

  always @(*) begin
    case (ext_nxt_off[3:2])
      2'd0:    ext_rt_pair = in_beat[EL_PRS_BT_DATA_LSB+4*8+:16];
      2'd1:    ext_rt_pair = in_beat[EL_PRS_BT_DATA_LSB+8*8+:16];
      2'd2:    ext_rt_pair = in_beat[EL_PRS_BT_DATA_LSB+12*8+:16];
      default: ext_rt_pair = in_beat[EL_PRS_BT_DATA_LSB+0*8+:16];
    endcase
  end

  wire [7:0] ext_rt_type = ext_rt_pair[7:0];
  wire [7:0] ext_rt_left = ext_rt_pair[15:8];

  reg ext_long_q;
  reg ext_rt_set_q;
  reg ext_rt_bad_q;

  wire ext_long = ext_here ? (ext_units >= EL_PRS_RT_UNITS_MIN) : ext_long_q;
  wire ext_rt_readable = ((ext_rt_type == EL_PRS_RT_TYPE_MIP6) ||
                          (ext_rt_type == EL_PRS_RT_TYPE_SRH)) && ext_long;
  wire ext_rt_active = ext_rt_now && (ext_rt_left != 8'd0);
  wire ext_rt_set = (!ext_first && ext_rt_set_q) || (ext_rt_active && ext_rt_readable);
  wire ext_rt_bad = (!ext_first && ext_rt_bad_q) || (ext_rt_active && !ext_rt_readable);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_long_q   <= 1'b0;
      ext_rt_set_q <= 1'b0;
      ext_rt_bad_q <= 1'b0;
    end else if (in_valid) begin
      ext_long_q   <= ext_long;
      ext_rt_set_q <= ext_rt_set;
      ext_rt_bad_q <= ext_rt_bad;
    end
  end

  wire ext_done_before = !ext_first && ext_done_q;
  wire ext_done = ext_done_before || ext_here;
  wire [EL_PRS_HOFF_W-1:0] ext_off = ext_done_before ? ext_off_q : ext_after;
  wire [7:0] ext_type = ext_done_before ? ext_type_q : ext_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_done_q <= 1'b0;
    end else if (in_valid) begin
      ext_done_q <= ext_done;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ext_off_q  <= ext_off;
      ext_type_q <= ext_type;
    end
  end

  // ==========================================================================
  // Stage output
  // ==========================================================================
  reg                   ext_valid_s1;
  reg [EL_PRS_BT_W-1:0] ext_beat_s1;
  reg [EL_PRS_ST_W-1:0] ext_state_s1;
  reg [EL_PRS_ST_W-1:0] ext_state;

  always @(*) begin
    ext_state = in_state;
    if (ext_done) begin
      ext_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W] = ext_off;
      ext_state[EL_PRS_ST_NXTTYP_LSB+:8]             = ext_type;
    end
    if (ext_rt_set) begin
      ext_state[EL_PRS_ST_RT_VALID]                 = 1'b1;
      ext_state[EL_PRS_ST_RTOFF_LSB+:EL_PRS_HOFF_W] = ext_nxt_off + EL_PRS_RT_ADDR_OFF;
    end
    ext_state[EL_PRS_ST_RT_BAD] = in_state[EL_PRS_ST_RT_BAD] || ext_rt_bad;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid_s1 <= 1'b0;
    end else begin
      ext_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ext_beat_s1  <= in_beat;
      ext_state_s1 <= ext_state;
    end
  end

  assign out_valid = ext_valid_s1;
  assign out_beat  = ext_beat_s1;
  assign out_state = ext_state_s1;

endmodule
