// ============================================================================
// el_dfa_patch.v : transition-set patch decode for one response
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa_patch (
    input  wire                                       full,
    input  wire [            EL_IMG_FULL_BLOCK_W-1:0] block,
    input  wire [                  EL_IMG_WORD_W-1:0] data,
    input  wire [EL_IMG_WORD_PAIRS*EL_IMG_PAIR_W-1:0] pairs,
    input  wire [              EL_IMG_WORD_PAIRS-1:0] mask,
    output reg  [             EL_IMG_SET_ENTRIES-1:0] patch_en,
    output reg  [                   EL_IMG_SET_W-1:0] patch_data
);

  // ==========================================================================
  // Pair and full-word decode
  // ==========================================================================
  integer patch_entry;
  integer patch_pair;

  always @(*) begin
    patch_en   = {EL_IMG_SET_ENTRIES{1'b0}};
    patch_data = {EL_IMG_SET_W{1'b0}};
    for (patch_entry = 0; patch_entry < EL_IMG_SET_ENTRIES; patch_entry = patch_entry + 1) begin
      if (full && (patch_entry[EL_IMG_CHAR_W-1:EL_IMG_CHAR_W-EL_IMG_FULL_BLOCK_W] == block)) begin
        patch_en[patch_entry] = 1'b1;
        patch_data[patch_entry*EL_IMG_INDEX_W+:EL_IMG_INDEX_W] =
            data[(patch_entry%EL_IMG_FULL_WORD_ENTRIES)*EL_IMG_INDEX_W+:EL_IMG_INDEX_W];
      end
      for (patch_pair = 0; patch_pair < EL_IMG_WORD_PAIRS; patch_pair = patch_pair + 1) begin
        if (mask[patch_pair] &&
            (pairs[patch_pair*EL_IMG_PAIR_W+EL_IMG_PAIR_CHAR_LSB+:EL_IMG_CHAR_W] ==
             patch_entry[EL_IMG_CHAR_W-1:0])) begin
          patch_en[patch_entry] = 1'b1;
          patch_data[patch_entry*EL_IMG_INDEX_W+:EL_IMG_INDEX_W] =
              patch_data[patch_entry*EL_IMG_INDEX_W+:EL_IMG_INDEX_W] |
              pairs[patch_pair*EL_IMG_PAIR_W+EL_IMG_PAIR_INDEX_LSB+:EL_IMG_INDEX_W];
        end
      end
    end
  end

endmodule
