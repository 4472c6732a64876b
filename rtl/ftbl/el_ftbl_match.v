// ============================================================================
// el_ftbl_match.v : signature block compare of the flow table
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_match (
    input wire [EL_AXI_DATA_W-1:0] block,
    input wire [      EL_FP_W-1:0] fp,
    input wire [              7:0] age_now,
    input wire [              7:0] age_limit,
    input wire [              2:0] expired_from,
    input wire                     hold_only,
    input wire [              1:0] hold_entry,

    output reg         hit,
    output reg  [ 1:0] hit_entry,
    output wire        hit_written,
    output wire        hit_held,
    output wire        hit_gen,
    output reg         space,
    output reg  [ 1:0] space_entry,
    output reg         expired,
    output reg  [ 1:0] expired_entry,
    output wire [63:0] expired_word
);

  // ==========================================================================
  // Entry scan
  // ==========================================================================
  // Ages are compared modulo 256. The sweep visits every bucket often enough
  // that a live entry is never older than the window.
  reg     [7:0] age_gap;
  integer       entry_index;

  always @(*) begin
    hit           = 1'b0;
    hit_entry     = 2'd0;
    space         = 1'b0;
    space_entry   = 2'd0;
    expired       = 1'b0;
    expired_entry = 2'd0;
    age_gap       = 8'd0;
    for (entry_index = 3; entry_index >= 0; entry_index = entry_index - 1) begin
      if (block[entry_index*64+EL_SIGE_VALID]
          && block[entry_index*64+EL_SIGE_FP_LSB+:EL_FP_W] == fp) begin
        hit       = 1'b1;
        hit_entry = entry_index[1:0];
      end
      if (!block[entry_index*64+EL_SIGE_VALID]) begin
        space       = 1'b1;
        space_entry = entry_index[1:0];
      end
      age_gap = age_now - block[entry_index*64+EL_SIGE_AGE_LSB+:EL_SIGE_AGE_W];
      if (block[entry_index*64+EL_SIGE_VALID] && age_gap > age_limit
          && entry_index >= {29'd0, expired_from}) begin
        expired       = 1'b1;
        expired_entry = entry_index[1:0];
      end
    end

    // a hold load takes its own entry if it is valid and held, whatever its age
    if (hold_only) begin
      expired = block[hold_entry*64+EL_SIGE_VALID] && block[hold_entry*64+EL_SIGE_HELD];
      expired_entry = hold_entry;
    end
  end

  assign expired_word = block[expired_entry*64+:64];

  // entry fields of the hit
  assign hit_written  = block[hit_entry*64+EL_SIGE_WRITTEN];
  assign hit_held     = block[hit_entry*64+EL_SIGE_HELD];
  assign hit_gen      = block[hit_entry*64+EL_SIGE_GEN_LSB];

endmodule
