// ============================================================================
// el_prs_rot.v : beat rotation to a header start lane
// ============================================================================

`include "el_defs.vh"

module el_prs_rot (
    input  wire [EL_AXIS_DATA_W-1:0] in_data,
    input  wire [               1:0] quad,
    output reg  [EL_AXIS_DATA_W-1:0] out_data
);

  // Headers past Ethernet start at an offset of 2 modulo 4, so lane 0 of the
  // output is input lane 2, 6, 10 or 14.
  always @(*) begin
    case (quad)
      2'd0:    out_data = {in_data[2*8-1:0], in_data[EL_AXIS_DATA_W-1:2*8]};
      2'd1:    out_data = {in_data[6*8-1:0], in_data[EL_AXIS_DATA_W-1:6*8]};
      2'd2:    out_data = {in_data[10*8-1:0], in_data[EL_AXIS_DATA_W-1:10*8]};
      default: out_data = {in_data[14*8-1:0], in_data[EL_AXIS_DATA_W-1:14*8]};
    endcase
  end

endmodule
