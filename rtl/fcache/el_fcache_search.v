// ============================================================================
// el_fcache_search.v : L2 search of ways, owners, victims and nodes
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_search #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer OWNERS = EL_FC_OWNERS,
    parameter integer VICTIMS = EL_FC_VICTIMS,
    parameter integer NODES = EL_FC_NODES,
    parameter integer OWNER_W = EL_FC_OWNER_W,
    parameter integer MISS_W = EL_FC_MISS_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer NODE_W = EL_FC_NODE_W,
    parameter integer WAYS = EL_FC_WAYS,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    // derived, never set by an instance
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer SET_WORD_W = WAYS * (EL_FCT_W + 2 + (OWNER_W - EL_FC_OWNER_W) +
        (FP_HI_W - EL_FC_FP_HI_W) + (SLOT_W - EL_SLOT_W))
) (
    // tag view and compares of the operation in L2
    input wire [SET_WORD_W-1:0] tag_view,
    input wire [WAYS-1:0] way_key_equal,
    input wire [WAYS-1:0] way_fp_equal,

    // owner, victim and node views
    input wire [OWNERS*EL_FCM_W-1:0] view_state,
    input wire [         OWNERS-1:0] owner_fp_equal,
    input wire [         MISSES-1:0] miss_lent_view,
    input wire [      VICTIMS*2-1:0] vview_state,
    input wire [        VICTIMS-1:0] victim_fp_equal,
    input wire [        VICTIMS-1:0] vview_lent,
    input wire [          NODES-1:0] node_free_view,

    // way fields of the tag view
    output reg  [             WAYS-1:0] way_valid,
    output reg  [             WAYS-1:0] way_parked,
    output reg  [             WAYS-1:0] way_closing,
    output reg  [             WAYS-1:0] way_deleting,
    output reg  [             WAYS-1:0] way_attached,
    output reg  [             WAYS-1:0] way_aged,
    output reg  [     WAYS*OWNER_W-1:0] way_owner,
    output reg  [     WAYS*FP_HI_W-1:0] way_fp,
    output reg  [      WAYS*SLOT_W-1:0] way_slot,
    output reg  [WAYS*EL_FC_PINS_W-1:0] way_pins,
    output wire [           2*WAYS-1:0] way_ranks,

    // ways
    output wire [ WAYS-1:0] hit_vector,
    output wire             way_collision,
    output reg  [WAY_W-1:0] hit_way,
    output reg  [WAY_W-1:0] free_way,
    output reg              free_way_found,
    output reg  [WAY_W-1:0] evict_way,
    output reg              evict_found,

    // owners
    output reg [ MISSES-1:0] miss_match,
    output reg [ MISS_W-1:0] miss_match_index,
    output reg [ MISS_W-1:0] free_miss,
    output reg [OWNER_W-1:0] free_park,
    output reg               owner_fp_hit,

    // victims and nodes
    output reg [ VICTIMS-1:0] victim_fp_match,
    output reg [VICTIM_W-1:0] victim_match_index,
    output reg [VICTIM_W-1:0] free_victim,
    output reg                free_victim_found,
    output reg                victim_probe_hit,
    output reg [  NODE_W-1:0] free_node
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  // Fields move by the width difference from the include file
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;

  localparam integer FCT_FP_LSB = EL_FCT_FP_LSB + OWNER_SHIFT;
  localparam integer FCT_SLOT_LSB = EL_FCT_SLOT_LSB + OWNER_SHIFT + FP_HI_SHIFT;
  localparam integer FCT_PINS_LSB = EL_FCT_PINS_LSB + OWNER_SHIFT + FP_HI_SHIFT + SLOT_SHIFT;
  localparam integer FCT_AGED = EL_FCT_AGED + OWNER_SHIFT + FP_HI_SHIFT + SLOT_SHIFT;
  localparam integer FCT_W = EL_FCT_W + OWNER_SHIFT + FP_HI_SHIFT + SLOT_SHIFT;
  localparam integer RANK_LSB = WAYS * FCT_W;

  // ==========================================================================
  // Way fields of the tag view
  // ==========================================================================
  assign way_ranks = tag_view[RANK_LSB+:2*WAYS];

  reg [WAYS-1:0] way_fp_match;
  reg [WAYS-1:0] way_candidate;
  integer way_index;
  reg [FCT_W-1:0] way_word;
  always @* begin
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      way_word = tag_view[way_index*FCT_W+:FCT_W];
      way_valid[way_index] = way_word[EL_FCT_VALID];
      way_parked[way_index] = way_word[EL_FCT_PARKED];
      way_closing[way_index] = way_word[EL_FCT_CLOSING];
      way_deleting[way_index] = way_word[EL_FCT_DELETING];
      way_attached[way_index] = way_word[EL_FCT_ATTACHED];
      way_aged[way_index] = way_word[FCT_AGED];
      way_owner[way_index*OWNER_W+:OWNER_W] = way_word[EL_FCT_OWNER_LSB+:OWNER_W];
      way_fp[way_index*FP_HI_W+:FP_HI_W] = way_word[FCT_FP_LSB+:FP_HI_W];
      way_slot[way_index*SLOT_W+:SLOT_W] = way_word[FCT_SLOT_LSB+:SLOT_W];
      way_pins[way_index*EL_FC_PINS_W+:EL_FC_PINS_W] = way_word[FCT_PINS_LSB+:EL_FC_PINS_W];
      way_fp_match[way_index] = way_valid[way_index] && !way_deleting[way_index] &&
          way_fp_equal[way_index];
      way_candidate[way_index] = way_valid[way_index] && !way_parked[way_index] &&
          !way_closing[way_index] && !way_deleting[way_index] && !way_attached[way_index] &&
          (way_word[FCT_PINS_LSB+:EL_FC_PINS_W] == {EL_FC_PINS_W{1'b0}});
    end
  end

  // ==========================================================================
  // Matches and free entries
  // ==========================================================================
  assign hit_vector    = way_fp_match & way_key_equal;
  assign way_collision = |(way_fp_match & ~way_key_equal);

  // The least recent candidate is found by comparing every pair of ways at
  // once; on equal ranks the lower way wins, as a scan in way order would.
  reg     [WAYS-1:0] evict_best;
  integer            scan_way;
  integer            other_way;
  always @* begin
    hit_way        = {WAY_W{1'b0}};
    free_way       = {WAY_W{1'b0}};
    free_way_found = 1'b0;
    evict_way      = {WAY_W{1'b0}};
    for (scan_way = WAYS - 1; scan_way >= 0; scan_way = scan_way - 1) begin
      if (hit_vector[scan_way]) hit_way = scan_way[WAY_W-1:0];
      if (!way_valid[scan_way]) begin
        free_way       = scan_way[WAY_W-1:0];
        free_way_found = 1'b1;
      end
    end
    for (scan_way = 0; scan_way < WAYS; scan_way = scan_way + 1) begin
      evict_best[scan_way] = way_candidate[scan_way];
      for (other_way = 0; other_way < WAYS; other_way = other_way + 1) begin
        if ((other_way < scan_way) && way_candidate[other_way] &&
            (way_ranks[other_way*2+:2] >= way_ranks[scan_way*2+:2]))
          evict_best[scan_way] = 1'b0;
        if ((other_way > scan_way) && way_candidate[other_way] &&
            (way_ranks[other_way*2+:2] > way_ranks[scan_way*2+:2]))
          evict_best[scan_way] = 1'b0;
      end
      if (evict_best[scan_way]) evict_way = scan_way[WAY_W-1:0];
    end
    evict_found = |way_candidate;
  end

  // miss entries holding the fingerprint
  integer                scan_owner;
  reg     [EL_FCM_W-1:0] scan_state;
  always @* begin
    miss_match_index = {MISS_W{1'b0}};
    free_miss        = {MISS_W{1'b0}};
    free_park        = MISSES[OWNER_W-1:0];
    owner_fp_hit     = 1'b0;
    for (scan_owner = OWNERS - 1; scan_owner >= 0; scan_owner = scan_owner - 1) begin
      scan_state = view_state[scan_owner*EL_FCM_W+:EL_FCM_W];
      if ((scan_state != EL_FCM_FREE) && owner_fp_equal[scan_owner]) owner_fp_hit = 1'b1;
      if (scan_owner < MISSES) begin
        miss_match[scan_owner] = ((scan_state == EL_FCM_WAIT) || (scan_state == EL_FCM_HELD) ||
                                  (scan_state == EL_FCM_NOFLOW)) && owner_fp_equal[scan_owner];
        if (miss_match[scan_owner]) miss_match_index = scan_owner[MISS_W-1:0];
        if ((scan_state == EL_FCM_FREE) && !miss_lent_view[scan_owner])
          free_miss = scan_owner[MISS_W-1:0];
      end else if (scan_state == EL_FCM_FREE) begin
        free_park = scan_owner[OWNER_W-1:0];
      end
    end
  end

  // victim buffer: fingerprints only, the key is compared beside the key RAM
  integer scan_victim;
  always @* begin
    victim_match_index = {VICTIM_W{1'b0}};
    free_victim        = {VICTIM_W{1'b0}};
    free_victim_found  = 1'b0;
    victim_probe_hit   = 1'b0;
    for (scan_victim = VICTIMS - 1; scan_victim >= 0; scan_victim = scan_victim - 1) begin
      victim_fp_match[scan_victim] = (vview_state[scan_victim*2+:2] == EL_FCV_WRITING) &&
          victim_fp_equal[scan_victim];
      if (victim_fp_match[scan_victim]) victim_match_index = scan_victim[VICTIM_W-1:0];
      if ((vview_state[scan_victim*2+:2] == EL_FCV_FREE) && !vview_lent[scan_victim]) begin
        free_victim       = scan_victim[VICTIM_W-1:0];
        free_victim_found = 1'b1;
      end
      if ((vview_state[scan_victim*2+:2] != EL_FCV_FREE) && victim_fp_equal[scan_victim])
        victim_probe_hit = 1'b1;
    end
  end

  // wait-list node
  integer scan_node;
  always @* begin
    free_node = {NODE_W{1'b0}};
    for (scan_node = NODES - 1; scan_node >= 0; scan_node = scan_node - 1) begin
      if (node_free_view[scan_node]) free_node = scan_node[NODE_W-1:0];
    end
  end

endmodule
