// ============================================================================
// el_ftbl_pick.v : round-robin pick among the operations
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_pick (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ EL_FT_OPS-1:0] request,
    input  wire                  accept,
    output wire                  any,
    output wire [ EL_FT_OPS-1:0] grant,
    output reg  [EL_FT_OP_W-1:0] index
);

  // ==========================================================================
  // First request at or above the pointer
  // ==========================================================================
  // The first set bit is found with a prefix OR of doubling shifts, so the
  // depth grows with log2 of the operation count instead of a carry chain.
  localparam integer OPS = EL_FT_OPS;

  reg  [OPS-1:0] pick_mask_q;
  wire [OPS-1:0] masked = request & pick_mask_q;

  function automatic [OPS-1:0] prefix_or(input [OPS-1:0] bits);
    integer shift;
    begin
      prefix_or = bits;
      for (shift = 1; shift < OPS; shift = shift * 2) begin
        prefix_or = prefix_or | (prefix_or << shift);
      end
    end
  endfunction

  wire [OPS-1:0] masked_prefix = prefix_or(masked);
  wire [OPS-1:0] plain_prefix = prefix_or(request);
  wire           use_masked = |masked;
  wire [OPS-1:0] pick_prefix = use_masked ? masked_prefix : plain_prefix;
  wire [OPS-1:0] pick_bits = use_masked ? masked : request;

  assign grant = pick_bits & ~(pick_prefix << 1);
  assign any   = |request;

  // ==========================================================================
  // Index
  // ==========================================================================
  integer bit_index;
  integer position;

  always @(*) begin
    index = {EL_FT_OP_W{1'b0}};
    for (bit_index = 0; bit_index < EL_FT_OP_W; bit_index = bit_index + 1) begin
      for (position = 0; position < OPS; position = position + 1) begin
        if (position[bit_index] && grant[position]) begin
          index[bit_index] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Pointer
  // ==========================================================================
  // The next search starts above the granted operation.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_mask_q <= {OPS{1'b1}};
    end else if (accept && any) begin
      pick_mask_q <= pick_prefix << 1;
    end
  end

endmodule
