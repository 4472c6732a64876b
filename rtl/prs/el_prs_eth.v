// ============================================================================
// el_prs_eth.v : parser Ethernet and VLAN stage
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_eth (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      in_valid,
    input  wire [EL_AXIS_DATA_W-1:0] in_data,
    input  wire [EL_AXIS_KEEP_W-1:0] in_keep,
    input  wire                      in_last,
    input  wire [    EL_TUSER_W-1:0] in_user,
    output wire                      out_valid,
    output wire [   EL_PRS_BT_W-1:0] out_beat,
    output wire [   EL_PRS_ST_W-1:0] out_state
);

  localparam [EL_PRS_INDEX_W-1:0] INDEX_MAX = {EL_PRS_INDEX_W{1'b1}};
  localparam [EL_LEN_W-1:0] LEN_MAX = {EL_LEN_W{1'b1}};

  // ==========================================================================
  // Frame position
  // ==========================================================================
  reg eth_mid_q;
  reg [EL_PRS_INDEX_W-1:0] eth_index_q;

  wire eth_first = !eth_mid_q;
  wire [EL_PRS_INDEX_W-1:0] eth_index =
      eth_first ? {EL_PRS_INDEX_W{1'b0}} :
      (eth_index_q == INDEX_MAX) ? INDEX_MAX : eth_index_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_mid_q   <= 1'b0;
      eth_index_q <= {EL_PRS_INDEX_W{1'b0}};
    end else if (in_valid) begin
      eth_mid_q   <= !in_last;
      eth_index_q <= eth_index;
    end
  end

  // ==========================================================================
  // Length so far
  // ==========================================================================
  reg [4:0] eth_keep_count;
  integer lane;

  always @(*) begin
    eth_keep_count = 5'd0;
    for (lane = 0; lane < EL_AXIS_KEEP_W; lane = lane + 1) begin
      eth_keep_count = eth_keep_count + {4'd0, in_keep[lane]};
    end
  end

  wire [EL_LEN_W-1:0] eth_length =
      (eth_index == INDEX_MAX) ? LEN_MAX : {eth_index, 4'd0} + {7'd0, eth_keep_count};

  // ==========================================================================
  // Type fields
  // ==========================================================================
  wire [15:0] eth_type0 = {in_data[12*8+:8], in_data[13*8+:8]};
  wire [15:0] eth_type1 = {in_data[0*8+:8], in_data[1*8+:8]};
  wire [15:0] eth_type2 = {in_data[4*8+:8], in_data[5*8+:8]};

  wire eth_tag0 = (eth_type0 == EL_PRS_TPID_CTAG) || (eth_type0 == EL_PRS_TPID_STAG);
  wire eth_tag1 = (eth_type1 == EL_PRS_TPID_CTAG) || (eth_type1 == EL_PRS_TPID_STAG);
  wire eth_tag2 = (eth_type2 == EL_PRS_TPID_CTAG) || (eth_type2 == EL_PRS_TPID_STAG);

  // ==========================================================================
  // Tag walk
  // ==========================================================================
  reg eth_tagged_q;
  reg eth_done_q;
  reg eth_ip4_q;
  reg eth_ip6_q;
  reg [EL_PRS_L3OFF_W-1:0] eth_l3off_q;

  reg eth_tagged;
  reg eth_done;
  reg eth_ip4;
  reg eth_ip6;
  reg [EL_PRS_L3OFF_W-1:0] eth_l3off;
  reg [15:0] eth_type;
  reg eth_resolve;

  always @(*) begin
    eth_tagged  = eth_first ? 1'b0 : eth_tagged_q;
    eth_done    = eth_first ? 1'b0 : eth_done_q;
    eth_ip4     = eth_first ? 1'b0 : eth_ip4_q;
    eth_ip6     = eth_first ? 1'b0 : eth_ip6_q;
    eth_l3off   = eth_first ? EL_PRS_L3OFF_NONE : eth_l3off_q;
    eth_type    = eth_type0;
    eth_resolve = 1'b0;

    if (eth_first) begin
      if (eth_tag0) begin
        eth_tagged = 1'b1;
      end else begin
        eth_resolve = 1'b1;
      end
    end else if (eth_index == 8'd1 && eth_tagged_q && !eth_done_q) begin
      eth_resolve = 1'b1;
      if (!eth_tag1) begin
        eth_l3off = EL_PRS_L3OFF_ONE;
        eth_type  = eth_type1;
      end else begin
        eth_l3off = EL_PRS_L3OFF_TWO;
        // A third tag is left as non-IP
        eth_type  = eth_tag2 ? eth_type0 : eth_type2;
      end
    end

    if (eth_resolve) begin
      eth_done = 1'b1;
      eth_ip4  = (eth_type == EL_PRS_ETYPE_IP4);
      eth_ip6  = (eth_type == EL_PRS_ETYPE_IP6);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_tagged_q <= 1'b0;
      eth_done_q   <= 1'b0;
      eth_ip4_q    <= 1'b0;
      eth_ip6_q    <= 1'b0;
      eth_l3off_q  <= EL_PRS_L3OFF_NONE;
    end else if (in_valid) begin
      eth_tagged_q <= eth_tagged;
      eth_done_q   <= eth_done;
      eth_ip4_q    <= eth_ip4;
      eth_ip6_q    <= eth_ip6;
      eth_l3off_q  <= eth_l3off;
    end
  end

  // ==========================================================================
  // Stage output
  // ==========================================================================
  reg                   eth_valid_s1;
  reg [EL_PRS_BT_W-1:0] eth_beat_s1;
  reg [EL_PRS_ST_W-1:0] eth_state_s1;
  reg [EL_PRS_BT_W-1:0] eth_beat;
  reg [EL_PRS_ST_W-1:0] eth_state;

  always @(*) begin
    eth_beat                                       = {EL_PRS_BT_W{1'b0}};
    eth_beat[EL_PRS_BT_DATA_LSB+:EL_AXIS_DATA_W]   = in_data;
    eth_beat[EL_PRS_BT_KEEP_LSB+:EL_AXIS_KEEP_W]   = in_keep;
    eth_beat[EL_PRS_BT_LAST]                       = in_last;
    eth_beat[EL_PRS_BT_FIRST]                      = eth_first;
    eth_beat[EL_PRS_BT_ERR]                        = in_user[EL_TUSER_ERR];
    eth_beat[EL_PRS_BT_PORT_LSB+:EL_PORT_W]        = in_user[EL_PORT_W-1:0];
    eth_beat[EL_PRS_BT_INDEX_LSB+:EL_PRS_INDEX_W]  = eth_index;

    eth_state                                      = {EL_PRS_ST_W{1'b0}};
    eth_state[EL_PRS_ST_L2_DONE]                   = eth_done;
    eth_state[EL_PRS_ST_IP4]                       = eth_ip4;
    eth_state[EL_PRS_ST_IP6]                       = eth_ip6;
    eth_state[EL_PRS_ST_L3OFF_LSB+:EL_PRS_L3OFF_W] = eth_l3off;
    eth_state[EL_PRS_ST_LEN_LSB+:EL_LEN_W]         = eth_length;
    eth_state[EL_PRS_ST_OVER]                      = eth_index[EL_PRS_INDEX_W-1];
    eth_state[EL_PRS_ST_V4END_LSB+:EL_PRS_HOFF_W]  = {7'd0, eth_l3off};
    eth_state[EL_PRS_ST_L3END_LSB+:EL_PRS_L3END_W] = {12'd0, eth_l3off};
    eth_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W] = EL_PRS_OFF_BEYOND;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eth_valid_s1 <= 1'b0;
    end else begin
      eth_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      eth_beat_s1  <= eth_beat;
      eth_state_s1 <= eth_state;
    end
  end

  assign out_valid = eth_valid_s1;
  assign out_beat  = eth_beat_s1;
  assign out_state = eth_state_s1;

endmodule
