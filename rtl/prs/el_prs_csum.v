// ============================================================================
// el_prs_csum.v : parser IPv4 header and TCP/UDP checksums
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_csum (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      in_valid,
    input  wire                      in_first,
    input  wire                      in_last,
    input  wire [EL_AXIS_DATA_W-1:0] in_data,
    input  wire [EL_AXIS_KEEP_W-1:0] in_keep,
    input  wire [EL_PRS_INDEX_W-1:0] in_index,
    input  wire                      in_ip4,
    input  wire                      in_ip,
    input  wire [EL_PRS_L3OFF_W-1:0] in_l3off,
    input  wire [ EL_PRS_HOFF_W-1:0] in_v4_end,
    input  wire                      in_present,
    input  wire [ EL_PRS_HOFF_W-1:0] in_nxt_off,
    input  wire [EL_PRS_L3END_W-1:0] in_body_end,
    input  wire [               7:0] in_proto,
    input  wire [             127:0] in_daddr,
    output wire                      out_valid,
    output wire                      out_ip_ok,
    output wire                      out_l4_ok
);

  // ==========================================================================
  // Lane masks
  // ==========================================================================
  // Lanes of this beat inside [range_from, range_to)
  function [EL_AXIS_KEEP_W-1:0] lane_span;
    input [EL_PRS_L3END_W-1:0] range_from;
    input [EL_PRS_L3END_W-1:0] range_to;
    input [EL_PRS_INDEX_W-1:0] index;
    reg [EL_PRS_L3END_W:0] from_rel;
    reg [EL_PRS_L3END_W:0] to_rel;
    reg [4:0] from_lane;
    reg [4:0] to_lane;
    reg [EL_AXIS_KEEP_W-1:0] from_fill;
    reg [EL_AXIS_KEEP_W-1:0] to_fill;
    begin
      from_rel = {1'b0, range_from} - {6'd0, index, 4'd0};
      to_rel = {1'b0, range_to} - {6'd0, index, 4'd0};
      from_lane = from_rel[EL_PRS_L3END_W] ? 5'd0 :
                  (from_rel[EL_PRS_L3END_W-1:4] != 0) ? 5'd16 : {1'b0, from_rel[3:0]};
      to_lane = to_rel[EL_PRS_L3END_W] ? 5'd0 :
                (to_rel[EL_PRS_L3END_W-1:4] != 0) ? 5'd16 : {1'b0, to_rel[3:0]};
      from_fill = from_lane[4] ? 16'hFFFF : (16'd1 << from_lane[3:0]) - 16'd1;
      to_fill = to_lane[4] ? 16'hFFFF : (16'd1 << to_lane[3:0]) - 16'd1;
      lane_span = to_fill & ~from_fill;
    end
  endfunction

  // The lanes give the source address only. The destination enters the
  // pseudo-header as the value from the frame record, because behind a
  // routing header it is the final destination and not the header's.
  wire [EL_PRS_L3END_W-1:0] cs_l3off = {12'd0, in_l3off};
  wire [EL_PRS_L3END_W-1:0] cs_addr_from = cs_l3off + (in_ip4 ? 17'd12 : 17'd8);
  wire [EL_PRS_L3END_W-1:0] cs_addr_to = cs_l3off + (in_ip4 ? 17'd16 : 17'd24);
  wire [EL_AXIS_KEEP_W-1:0] cs_span_ip = lane_span(cs_l3off, {5'd0, in_v4_end}, in_index);
  wire [EL_AXIS_KEEP_W-1:0] cs_span_body = lane_span({5'd0, in_nxt_off}, in_body_end, in_index);
  wire [EL_AXIS_KEEP_W-1:0] cs_span_addr = lane_span(cs_addr_from, cs_addr_to, in_index);

  reg                       cs_valid_s0;
  reg                       cs_first_s0;
  reg                       cs_last_s0;
  reg  [EL_AXIS_DATA_W-1:0] cs_data_s0;
  reg  [EL_AXIS_KEEP_W-1:0] cs_mask_ip_s0;
  reg  [EL_AXIS_KEEP_W-1:0] cs_mask_l4_s0;
  reg  [              15:0] cs_length_s0;
  reg  [               7:0] cs_proto_s0;
  reg  [             127:0] cs_daddr_s0;

  always @(posedge clk) begin
    if (in_valid) begin
      cs_first_s0 <= in_first;
      cs_last_s0 <= in_last;
      cs_data_s0 <= in_data;
      cs_mask_ip_s0 <= in_ip4 ? (cs_span_ip & in_keep) : {EL_AXIS_KEEP_W{1'b0}};
      cs_mask_l4_s0 <= ((in_present ? cs_span_body : {EL_AXIS_KEEP_W{1'b0}}) |
                        (in_ip ? cs_span_addr : {EL_AXIS_KEEP_W{1'b0}})) & in_keep;
      cs_length_s0 <= in_body_end[15:0] - {4'd0, in_nxt_off};
      cs_proto_s0 <= in_proto;
      cs_daddr_s0 <= in_daddr;
    end
  end

  // ==========================================================================
  // Masked words, first adder level
  // ==========================================================================
  reg [15:0] cs_word_ip[0:EL_PRS_CSUM_WORDS-1];
  reg [15:0] cs_word_l4[0:EL_PRS_CSUM_WORDS-1];
  integer word;

  always @(*) begin
    for (word = 0; word < EL_PRS_CSUM_WORDS; word = word + 1) begin
      cs_word_ip[word] = {
        cs_mask_ip_s0[2*word] ? cs_data_s0[(2*word)*8+:8] : 8'd0,
        cs_mask_ip_s0[2*word+1] ? cs_data_s0[(2*word+1)*8+:8] : 8'd0
      };
      cs_word_l4[word] = {
        cs_mask_l4_s0[2*word] ? cs_data_s0[(2*word)*8+:8] : 8'd0,
        cs_mask_l4_s0[2*word+1] ? cs_data_s0[(2*word+1)*8+:8] : 8'd0
      };
    end
  end

  reg        cs_valid_s1;
  reg        cs_first_s1;
  reg        cs_last_s1;
  reg [16:0] cs_ip_s1     [0:3];
  reg [16:0] cs_l4_s1     [0:3];
  reg [15:0] cs_length_s1;
  reg [ 7:0] cs_proto_s1;
  reg [16:0] cs_dst_s1    [0:3];

  always @(posedge clk) begin
    if (cs_valid_s0) begin
      cs_first_s1  <= cs_first_s0;
      cs_last_s1   <= cs_last_s0;
      cs_ip_s1[0]  <= {1'b0, cs_word_ip[0]} + {1'b0, cs_word_ip[1]};
      cs_ip_s1[1]  <= {1'b0, cs_word_ip[2]} + {1'b0, cs_word_ip[3]};
      cs_ip_s1[2]  <= {1'b0, cs_word_ip[4]} + {1'b0, cs_word_ip[5]};
      cs_ip_s1[3]  <= {1'b0, cs_word_ip[6]} + {1'b0, cs_word_ip[7]};
      cs_l4_s1[0]  <= {1'b0, cs_word_l4[0]} + {1'b0, cs_word_l4[1]};
      cs_l4_s1[1]  <= {1'b0, cs_word_l4[2]} + {1'b0, cs_word_l4[3]};
      cs_l4_s1[2]  <= {1'b0, cs_word_l4[4]} + {1'b0, cs_word_l4[5]};
      cs_l4_s1[3]  <= {1'b0, cs_word_l4[6]} + {1'b0, cs_word_l4[7]};
      cs_length_s1 <= cs_length_s0;
      cs_proto_s1  <= cs_proto_s0;
      cs_dst_s1[0] <= {1'b0, cs_daddr_s0[0*16+:16]} + {1'b0, cs_daddr_s0[1*16+:16]};
      cs_dst_s1[1] <= {1'b0, cs_daddr_s0[2*16+:16]} + {1'b0, cs_daddr_s0[3*16+:16]};
      cs_dst_s1[2] <= {1'b0, cs_daddr_s0[4*16+:16]} + {1'b0, cs_daddr_s0[5*16+:16]};
      cs_dst_s1[3] <= {1'b0, cs_daddr_s0[6*16+:16]} + {1'b0, cs_daddr_s0[7*16+:16]};
    end
  end

  // ==========================================================================
  // Second and third adder levels
  // ==========================================================================
  reg        cs_valid_s2;
  reg        cs_first_s2;
  reg        cs_last_s2;
  reg [17:0] cs_ip_s2     [0:1];
  reg [17:0] cs_l4_s2     [0:1];
  reg [16:0] cs_pseudo_s2;
  reg [17:0] cs_dst_s2    [0:1];

  always @(posedge clk) begin
    if (cs_valid_s1) begin
      cs_first_s2  <= cs_first_s1;
      cs_last_s2   <= cs_last_s1;
      cs_ip_s2[0]  <= {1'b0, cs_ip_s1[0]} + {1'b0, cs_ip_s1[1]};
      cs_ip_s2[1]  <= {1'b0, cs_ip_s1[2]} + {1'b0, cs_ip_s1[3]};
      cs_l4_s2[0]  <= {1'b0, cs_l4_s1[0]} + {1'b0, cs_l4_s1[1]};
      cs_l4_s2[1]  <= {1'b0, cs_l4_s1[2]} + {1'b0, cs_l4_s1[3]};
      cs_pseudo_s2 <= {1'b0, cs_length_s1} + {9'd0, cs_proto_s1};
      cs_dst_s2[0] <= {1'b0, cs_dst_s1[0]} + {1'b0, cs_dst_s1[1]};
      cs_dst_s2[1] <= {1'b0, cs_dst_s1[2]} + {1'b0, cs_dst_s1[3]};
    end
  end

  reg        cs_valid_s3;
  reg        cs_first_s3;
  reg        cs_last_s3;
  reg [18:0] cs_ip_s3;
  reg [18:0] cs_l4_s3;
  reg [16:0] cs_pseudo_s3;
  reg [18:0] cs_dst_s3;

  always @(posedge clk) begin
    if (cs_valid_s2) begin
      cs_first_s3  <= cs_first_s2;
      cs_last_s3   <= cs_last_s2;
      cs_ip_s3     <= {1'b0, cs_ip_s2[0]} + {1'b0, cs_ip_s2[1]};
      cs_l4_s3     <= {1'b0, cs_l4_s2[0]} + {1'b0, cs_l4_s2[1]};
      cs_pseudo_s3 <= cs_pseudo_s2;
      cs_dst_s3    <= {1'b0, cs_dst_s2[0]} + {1'b0, cs_dst_s2[1]};
    end
  end

  // ==========================================================================
  // Frame accumulation
  // ==========================================================================
  reg                    cs_done_s4;
  reg [EL_PRS_ACC_W-1:0] cs_ip_s4;
  reg [EL_PRS_ACC_W-1:0] cs_l4_s4;
  reg [            19:0] cs_pseudo_s4;

  always @(posedge clk) begin
    if (cs_valid_s3) begin
      cs_ip_s4     <= (cs_first_s3 ? {EL_PRS_ACC_W{1'b0}} : cs_ip_s4) + {8'd0, cs_ip_s3};
      cs_l4_s4     <= (cs_first_s3 ? {EL_PRS_ACC_W{1'b0}} : cs_l4_s4) + {8'd0, cs_l4_s3};
      cs_pseudo_s4 <= {3'd0, cs_pseudo_s3} + {1'b0, cs_dst_s3};
    end
  end

  // ==========================================================================
  // End-around folds
  // ==========================================================================
  reg        cs_done_s5;
  reg [17:0] cs_ip_s5;
  reg [19:0] cs_l4_s5;
  reg        cs_done_s6;
  reg [16:0] cs_ip_s6;
  reg [16:0] cs_l4_s6;

  always @(posedge clk) begin
    if (cs_done_s4) begin
      cs_ip_s5 <= {2'd0, cs_ip_s4[15:0]} + {7'd0, cs_ip_s4[EL_PRS_ACC_W-1:16]};
      cs_l4_s5 <= {4'd0, cs_l4_s4[15:0]} + {9'd0, cs_l4_s4[EL_PRS_ACC_W-1:16]} + cs_pseudo_s4;
    end
    if (cs_done_s5) begin
      cs_ip_s6 <= {1'b0, cs_ip_s5[15:0]} + {15'd0, cs_ip_s5[17:16]};
      cs_l4_s6 <= {1'b0, cs_l4_s5[15:0]} + {13'd0, cs_l4_s5[19:16]};
    end
  end

  // ==========================================================================
  // Stage valids
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_valid_s0 <= 1'b0;
      cs_valid_s1 <= 1'b0;
      cs_valid_s2 <= 1'b0;
      cs_valid_s3 <= 1'b0;
      cs_done_s4  <= 1'b0;
      cs_done_s5  <= 1'b0;
      cs_done_s6  <= 1'b0;
    end else begin
      cs_valid_s0 <= in_valid;
      cs_valid_s1 <= cs_valid_s0;
      cs_valid_s2 <= cs_valid_s1;
      cs_valid_s3 <= cs_valid_s2;
      cs_done_s4  <= cs_valid_s3 && cs_last_s3;
      cs_done_s5  <= cs_done_s4;
      cs_done_s6  <= cs_done_s5;
    end
  end

  // A good sum folds to 0xFFFF; the last fold is read off the 17-bit value
  // instead of adding its carry again.
  assign out_valid = cs_done_s6;
  assign out_ip_ok = (cs_ip_s6 == 17'h0FFFF) || (cs_ip_s6 == 17'h1FFFE);
  assign out_l4_ok = (cs_l4_s6 == 17'h0FFFF) || (cs_l4_s6 == 17'h1FFFE);

endmodule
