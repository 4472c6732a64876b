// ============================================================================
// el_fkey_lane.v : one 32-bit keyed hash lane over the flow key
// ============================================================================

`include "el_defs.vh"
`include "el_fkey_defs.vh"

module el_fkey_lane #(
    parameter [31:0] LANE_CONST = 32'h00000000
) (
    input  wire                clk,
    input  wire                advance,
    input  wire [EL_KEY_W-1:0] in_key,
    input  wire [        31:0] seed,
    output wire [        31:0] hash
);

  // ==========================================================================
  // Mixing functions
  // ==========================================================================
  function [31:0] rotl;
    input [31:0] value;
    input integer amount;
    begin
      rotl = (value << amount) | (value >> (32 - amount));
    end
  endfunction

  function [31:0] mix;
    input [31:0] left;
    input [31:0] right;
    input [31:0] key;
    begin
      mix = rotl((left ^ key) + right, 11) ^ rotl(right, 19);
    end
  endfunction

  function [31:0] finish;
    input [31:0] value;
    input [31:0] key;
    input integer first_rotation;
    input integer second_rotation;
    begin
      finish = (value ^ rotl(value, first_rotation)) + (rotl(value, second_rotation) ^ key);
    end
  endfunction

  wire [EL_FK_KEY_WORDS*32-1:0] lane_words = {{EL_FK_KEY_PAD{1'b0}}, in_key};
  wire [31:0] lane_seed = seed ^ LANE_CONST;

  // ==========================================================================
  // Tree levels
  // ==========================================================================
  reg [31:0] lane_level1_s1[0:4];
  reg [31:0] lane_level2_s2[0:2];
  reg [31:0] lane_level3_s3[0:1];
  reg [31:0] lane_level4_s4;
  reg [31:0] lane_final1_s5;
  reg [31:0] lane_final2_s6;

  always @(posedge clk) begin
    if (advance) begin
      lane_level1_s1[0] <= mix(lane_words[0*32+:32], lane_words[1*32+:32], lane_seed ^ EL_FK_NODE0);
      lane_level1_s1[1] <= mix(lane_words[2*32+:32], lane_words[3*32+:32], lane_seed ^ EL_FK_NODE1);
      lane_level1_s1[2] <= mix(lane_words[4*32+:32], lane_words[5*32+:32], lane_seed ^ EL_FK_NODE2);
      lane_level1_s1[3] <= mix(lane_words[6*32+:32], lane_words[7*32+:32], lane_seed ^ EL_FK_NODE3);
      lane_level1_s1[4] <= mix(lane_words[8*32+:32], lane_words[9*32+:32], lane_seed ^ EL_FK_NODE4);

      lane_level2_s2[0] <= mix(lane_level1_s1[0], lane_level1_s1[1], lane_seed ^ EL_FK_NODE5);
      lane_level2_s2[1] <= mix(lane_level1_s1[2], lane_level1_s1[3], lane_seed ^ EL_FK_NODE6);
      lane_level2_s2[2] <= lane_level1_s1[4];

      lane_level3_s3[0] <= mix(lane_level2_s2[0], lane_level2_s2[1], lane_seed ^ EL_FK_NODE7);
      lane_level3_s3[1] <= lane_level2_s2[2];

      lane_level4_s4 <= mix(lane_level3_s3[0], lane_level3_s3[1], lane_seed);

      lane_final1_s5 <= finish(lane_level4_s4, lane_seed, 7, 22);
      lane_final2_s6 <= finish(lane_final1_s5, ~lane_seed, 13, 26);
    end
  end

  assign hash = lane_final2_s6;

endmodule
