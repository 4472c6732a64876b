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
  wire ext_nxt_valid = in_state[EL_PRS_ST_NXT_VALID];
  wire [EL_PRS_HOFF_W-1:0] ext_nxt_off = in_state[EL_PRS_ST_NXTOFF_LSB+:EL_PRS_HOFF_W];
  wire [7:0] ext_nxt_type = in_state[EL_PRS_ST_NXTTYP_LSB+:8];

  wire ext_skippable = (ext_nxt_type == EL_PRS_NH_HOP) ||
                       (ext_nxt_type == EL_PRS_NH_ROUTE) ||
                       (ext_nxt_type == EL_PRS_NH_DEST);
  wire ext_here = ext_nxt_valid && ext_skippable && !ext_nxt_off[EL_PRS_HOFF_W-1] &&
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
