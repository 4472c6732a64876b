// ============================================================================
// el_fcache_l2.v : L2 search, owner targets and decision
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_l2 #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer OWNERS = EL_FC_OWNERS,
    parameter integer VICTIMS = EL_FC_VICTIMS,
    parameter integer NODES = EL_FC_NODES,
    parameter integer OWNER_W = EL_FC_OWNER_W,
    parameter integer MISS_W = EL_FC_MISS_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer NODE_W = EL_FC_NODE_W,
    parameter integer COUNT_W = EL_FC_COUNT_W,
    parameter integer WAYS = EL_FC_WAYS,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer KEY_W = EL_KEY_W,
    parameter integer BUCKET_W = EL_BUCKET_W,
    parameter integer DELETES = EL_FC_DELETES,
    parameter integer FLOW_W = SET_W + WAY_W,
    // derived, never set by an instance
    parameter integer DELETE_W = $clog2(DELETES + 1),
    parameter integer MKEY_W = KEY_W + 2 * BUCKET_W,
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer FCQ_W = EL_FCQ_W + (FLOW_W - EL_FLOW_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (MISS_W - EL_FC_MISS_W) + (SLOT_W - EL_SLOT_W) + (FP_HI_W - EL_FC_FP_HI_W),
    parameter integer FCP_W = EL_FCP_W + (SET_W - EL_CACHE_SET_W) + (WAY_W - EL_FC_WAY_W) +
        (OWNER_W - EL_FC_OWNER_W) + (SLOT_W - EL_SLOT_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (FP_W - EL_FP_W) + (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W),
    parameter integer SET_WORD_W = WAYS * (EL_FCT_W + 2 + (OWNER_W - EL_FC_OWNER_W) +
        (FP_HI_W - EL_FC_FP_HI_W) + (SLOT_W - EL_SLOT_W))
) (
    input wire clk,

    // operation in L2 and its set
    input wire                  l2_valid,
    input wire [     FCP_W-1:0] l2_op,
    input wire [SET_WORD_W-1:0] tag_view,
    input wire [WAYS*KEY_W-1:0] key_view,
    input wire [      WAYS-1:0] way_key_equal,
    input wire [      WAYS-1:0] way_fp_equal,

    // owner, victim and node views
    input wire [OWNERS*EL_FCM_W-1:0] view_state,
    input wire [    OWNERS*FP_W-1:0] view_fp,
    input wire [   OWNERS*WAY_W-1:0] view_way,
    input wire [  OWNERS*SLOT_W-1:0] view_slot,
    input wire [OWNERS*EL_LKS_W-1:0] view_status,
    input wire [         OWNERS-1:0] view_new,
    input wire [         OWNERS-1:0] view_vv,
    input wire [OWNERS*VICTIM_W-1:0] view_victim,
    input wire [  OWNERS*NODE_W-1:0] view_head,
    input wire [  OWNERS*NODE_W-1:0] view_tail,
    input wire [ OWNERS*COUNT_W-1:0] view_count,
    input wire [         NODE_W-1:0] replay_next,
    input wire                       replay_next_create,
    input wire [       DELETE_W-1:0] delete_view,
    input wire [         OWNERS-1:0] owner_fp_equal,
    input wire [         MISSES-1:0] miss_lent_view,
    input wire [      VICTIMS*2-1:0] vview_state,
    input wire [        VICTIMS-1:0] victim_fp_equal,
    input wire [        VICTIMS-1:0] vview_lent,
    input wire [          NODES-1:0] node_free_view,

    // miss-entry and victim keys
    output wire [  MISS_W-1:0] miss_match_index,
    output wire [VICTIM_W-1:0] victim_match_index,
    input  wire                miss_key_equal,
    input  wire                victim_key_equal,
    input  wire [  SLOT_W-1:0] victim_slot,
    input  wire [  MKEY_W-1:0] owner_mkey,

    // L3 write record
    output reg                  w_tag_we,
    output reg [SET_WORD_W-1:0] w_tag,
    output reg                  w_key_we,
    output reg [     WAY_W-1:0] w_key_way,
    output reg [     KEY_W-1:0] w_key,
    output reg                  w_own_we,
    output reg [   OWNER_W-1:0] w_own,
    output reg [  EL_FCM_W-1:0] w_own_state,
    output reg [      FP_W-1:0] w_own_fp,
    output reg [     WAY_W-1:0] w_own_way,
    output reg [    SLOT_W-1:0] w_own_slot,
    output reg [  EL_LKS_W-1:0] w_own_status,
    output reg                  w_own_new,
    output reg                  w_own_vv,
    output reg [  VICTIM_W-1:0] w_own_victim,
    output reg [    NODE_W-1:0] w_own_head,
    output reg [    NODE_W-1:0] w_own_tail,
    output reg [   COUNT_W-1:0] w_own_count,
    output reg                  w_own_due,
    output reg                  w_own_list,
    output reg                  w_mkey_we,
    output reg                  w_vic_we,
    output reg [  VICTIM_W-1:0] w_vic,
    output reg [           1:0] w_vic_state,
    output reg [      FP_W-1:0] w_vic_fp,
    output reg [    SLOT_W-1:0] w_vic_slot,
    output reg [     KEY_W-1:0] w_vic_key,
    output reg                  w_vic_lend,
    output reg                  w_push,
    output reg [    NODE_W-1:0] w_push_node,
    output reg                  w_push_create,
    output reg                  w_link,
    output reg [    NODE_W-1:0] w_link_node,
    output reg                  w_pop,
    output reg [    NODE_W-1:0] w_pop_node,
    output reg                  w_cmd,
    output reg [     FCQ_W-1:0] w_cmd_data,
    output reg                  w_cmd_pool,
    output reg                  w_req,
    output reg [  EL_FCG_W-1:0] w_req_source,
    output reg                  w_req_create,
    output reg [   FP_HI_W-1:0] w_req_fp_hi,
    output reg [    SLOT_W-1:0] w_req_slot,
    output reg                  w_probe,
    output reg                  w_probe_hit,
    output reg [           2:0] w_cnt,
    output reg                  w_due_set,
    output reg                  w_due_victim,
    output reg                  w_del_inc,
    output reg                  w_del_dec,
    output reg [2*BUCKET_W-1:0] w_req_buckets
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer LIST_W = EL_FCM_W + 2 * NODE_W + COUNT_W;

  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;

  localparam integer FCP_WAY_LSB = EL_FCP_WAY_LSB + SET_SHIFT;
  localparam integer FCP_OWNER_LSB = EL_FCP_OWNER_LSB + SET_SHIFT + WAY_SHIFT;
  localparam integer FCP_PORTOP_LSB = EL_FCP_PORTOP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;

  wire [         EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [            WAY_W-1:0] l2_way = l2_op[FCP_WAY_LSB+:WAY_W];
  wire [          OWNER_W-1:0] l2_owner = l2_op[FCP_OWNER_LSB+:OWNER_W];
  wire [        EL_FCOP_W-1:0] l2_portop = l2_op[FCP_PORTOP_LSB+:EL_FCOP_W];

  // ==========================================================================
  // Search of ways, owners, victims and nodes
  // ==========================================================================
  wire [             WAYS-1:0] way_valid;
  wire [             WAYS-1:0] way_parked;
  wire [             WAYS-1:0] way_closing;
  wire [             WAYS-1:0] way_deleting;
  wire [             WAYS-1:0] way_attached;
  wire [             WAYS-1:0] way_aged;
  wire [     WAYS*OWNER_W-1:0] way_owner;
  wire [     WAYS*FP_HI_W-1:0] way_fp;
  wire [      WAYS*SLOT_W-1:0] way_slot;
  wire [WAYS*EL_FC_PINS_W-1:0] way_pins;
  wire [           2*WAYS-1:0] way_ranks;
  wire [             WAYS-1:0] hit_vector;
  wire                         way_collision;
  wire [            WAY_W-1:0] hit_way;
  wire [            WAY_W-1:0] free_way;
  wire                         free_way_found;
  wire [            WAY_W-1:0] evict_way;
  wire                         evict_found;
  wire [           MISSES-1:0] miss_match;
  wire [           MISS_W-1:0] free_miss;
  wire [          OWNER_W-1:0] free_park;
  wire                         owner_fp_hit;
  wire [          VICTIMS-1:0] victim_fp_match;
  wire [         VICTIM_W-1:0] free_victim;
  wire                         free_victim_found;
  wire                         victim_probe_hit;
  wire [           NODE_W-1:0] free_node;

  el_fcache_search #(
      .MISSES  (MISSES),
      .OWNERS  (OWNERS),
      .VICTIMS (VICTIMS),
      .NODES   (NODES),
      .OWNER_W (OWNER_W),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .NODE_W  (NODE_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W)
  ) u_search (
      .tag_view          (tag_view),
      .way_key_equal     (way_key_equal),
      .way_fp_equal      (way_fp_equal),
      .view_state        (view_state),
      .owner_fp_equal    (owner_fp_equal),
      .miss_lent_view    (miss_lent_view),
      .vview_state       (vview_state),
      .victim_fp_equal   (victim_fp_equal),
      .vview_lent        (vview_lent),
      .node_free_view    (node_free_view),
      .way_valid         (way_valid),
      .way_parked        (way_parked),
      .way_closing       (way_closing),
      .way_deleting      (way_deleting),
      .way_attached      (way_attached),
      .way_aged          (way_aged),
      .way_owner         (way_owner),
      .way_fp            (way_fp),
      .way_slot          (way_slot),
      .way_pins          (way_pins),
      .way_ranks         (way_ranks),
      .hit_vector        (hit_vector),
      .way_collision     (way_collision),
      .hit_way           (hit_way),
      .free_way          (free_way),
      .free_way_found    (free_way_found),
      .evict_way         (evict_way),
      .evict_found       (evict_found),
      .miss_match        (miss_match),
      .miss_match_index  (miss_match_index),
      .free_miss         (free_miss),
      .free_park         (free_park),
      .owner_fp_hit      (owner_fp_hit),
      .victim_fp_match   (victim_fp_match),
      .victim_match_index(victim_match_index),
      .free_victim       (free_victim),
      .free_victim_found (free_victim_found),
      .victim_probe_hit  (victim_probe_hit),
      .free_node         (free_node)
  );

  // ==========================================================================
  // Owner targets
  // ==========================================================================
  // The owner a lookup joins is known only after the key compares, so it
  // selects just the list fields; every other field comes from the owner
  // the operation names, which is known early.
  reg  [OWNER_W-1:0] target;
  reg  [OWNER_W-1:0] list_target;
  wire [OWNER_W-1:0] way_owner_l2 = way_owner[l2_way*OWNER_W+:OWNER_W];
  wire [OWNER_W-1:0] way_owner_hit = way_owner[hit_way*OWNER_W+:OWNER_W];

  always @* begin
    case (l2_kind)
      EL_FCO_LOOKUP: target = {1'b0, free_miss};
      EL_FCO_TIMER: target = way_owner_l2;
      EL_FCO_PORT: begin
        if ((l2_portop == EL_FCOP_PARK) && !way_attached[l2_way]) target = free_park;
        else target = way_owner_l2;
      end
      default: target = l2_owner;
    endcase
    list_target = target;
    if (l2_kind == EL_FCO_LOOKUP) begin
      if (|hit_vector) list_target = way_owner_hit;
      else if (|miss_match) list_target = {1'b0, miss_match_index};
    end
  end

  // List fields of every owner that a lookup can join, chosen once the key
  // compares are known
  function automatic [LIST_W-1:0] list_fields(input [OWNER_W-1:0] owner);
    list_fields = {
      view_state[owner*EL_FCM_W+:EL_FCM_W],
      view_head[owner*NODE_W+:NODE_W],
      view_tail[owner*NODE_W+:NODE_W],
      view_count[owner*COUNT_W+:COUNT_W]
    };
  endfunction

  reg [LIST_W-1:0] way_list[0:WAYS-1];
  integer list_way;
  always @* begin
    for (list_way = 0; list_way < WAYS; list_way = list_way + 1) begin
      way_list[list_way] = list_fields(way_owner[list_way*OWNER_W+:OWNER_W]);
    end
  end

  wire [LIST_W-1:0] miss_list = list_fields({1'b0, miss_match_index});
  wire [LIST_W-1:0] target_list = list_fields(target);
  wire lookup_hit = (l2_kind == EL_FCO_LOOKUP) && (|hit_vector);
  wire lookup_miss = (l2_kind == EL_FCO_LOOKUP) && (|miss_match);
  wire [LIST_W-1:0] joined_list = lookup_hit ? way_list[hit_way] :
      lookup_miss ? miss_list : target_list;

  wire [EL_FCM_W-1:0] list_state;
  wire [NODE_W-1:0] list_head;
  wire [NODE_W-1:0] list_tail;
  wire [COUNT_W-1:0] list_count;
  assign {list_state, list_head, list_tail, list_count} = joined_list;

  wire [  EL_FCM_W-1:0] tgt_state = view_state[target*EL_FCM_W+:EL_FCM_W];
  wire [      FP_W-1:0] tgt_fp = view_fp[target*FP_W+:FP_W];
  wire [     WAY_W-1:0] tgt_way = view_way[target*WAY_W+:WAY_W];
  wire [    SLOT_W-1:0] tgt_slot = view_slot[target*SLOT_W+:SLOT_W];
  wire [  EL_LKS_W-1:0] tgt_status = view_status[target*EL_LKS_W+:EL_LKS_W];
  wire                  tgt_new = view_new[target];
  wire                  tgt_vv = view_vv[target];
  wire [  VICTIM_W-1:0] tgt_victim = view_victim[target*VICTIM_W+:VICTIM_W];
  wire [    NODE_W-1:0] tgt_head = view_head[target*NODE_W+:NODE_W];
  wire [    NODE_W-1:0] tgt_tail = view_tail[target*NODE_W+:NODE_W];
  wire [   COUNT_W-1:0] tgt_count = view_count[target*COUNT_W+:COUNT_W];

  // ==========================================================================
  // Decision
  // ==========================================================================
  wire                  d_tag_we;
  wire [SET_WORD_W-1:0] d_tag;
  wire                  d_key_we;
  wire [     WAY_W-1:0] d_key_way;
  wire [     KEY_W-1:0] d_key;
  wire                  d_own_we;
  wire [   OWNER_W-1:0] d_own;
  wire [  EL_FCM_W-1:0] d_own_state;
  wire [      FP_W-1:0] d_own_fp;
  wire [     WAY_W-1:0] d_own_way;
  wire [    SLOT_W-1:0] d_own_slot;
  wire [  EL_LKS_W-1:0] d_own_status;
  wire                  d_own_new;
  wire                  d_own_vv;
  wire [  VICTIM_W-1:0] d_own_victim;
  wire [    NODE_W-1:0] d_own_head;
  wire [    NODE_W-1:0] d_own_tail;
  wire [   COUNT_W-1:0] d_own_count;
  wire                  d_own_due;
  wire                  d_own_list;
  wire                  d_mkey_we;
  wire                  d_vic_we;
  wire [  VICTIM_W-1:0] d_vic;
  wire [           1:0] d_vic_state;
  wire [      FP_W-1:0] d_vic_fp;
  wire [    SLOT_W-1:0] d_vic_slot;
  wire [     KEY_W-1:0] d_vic_key;
  wire                  d_vic_lend;
  wire                  d_push;
  wire [    NODE_W-1:0] d_push_node;
  wire                  d_push_create;
  wire                  d_link;
  wire [    NODE_W-1:0] d_link_node;
  wire                  d_pop;
  wire [    NODE_W-1:0] d_pop_node;
  wire                  d_cmd;
  wire [     FCQ_W-1:0] d_cmd_data;
  wire                  d_cmd_pool;
  wire                  d_req;
  wire [  EL_FCG_W-1:0] d_req_source;
  wire                  d_req_create;
  wire [   FP_HI_W-1:0] d_req_fp_hi;
  wire [    SLOT_W-1:0] d_req_slot;
  wire                  d_probe;
  wire                  d_probe_hit;
  wire [           2:0] d_cnt;
  wire                  d_due_set;
  wire                  d_due_victim;
  wire                  d_del_inc;
  wire                  d_del_dec;

  el_fcache_decide #(
      .MISSES  (MISSES),
      .VICTIMS (VICTIMS),
      .OWNER_W (OWNER_W),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .NODE_W  (NODE_W),
      .COUNT_W (COUNT_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W),
      .DELETES (DELETES),
      .FLOW_W  (FLOW_W)
  ) u_decide (
      .l2_valid          (l2_valid),
      .l2_op             (l2_op),
      .way_valid         (way_valid),
      .way_parked        (way_parked),
      .way_closing       (way_closing),
      .way_deleting      (way_deleting),
      .way_attached      (way_attached),
      .way_aged          (way_aged),
      .way_owner         (way_owner),
      .way_fp            (way_fp),
      .way_slot          (way_slot),
      .way_pins          (way_pins),
      .way_ranks         (way_ranks),
      .key_view          (key_view),
      .miss_key_equal    (miss_key_equal),
      .victim_key_equal  (victim_key_equal),
      .victim_slot       (victim_slot),
      .owner_key         (owner_mkey[KEY_W-1:0]),
      .target            (target),
      .tgt_state         (tgt_state),
      .tgt_fp            (tgt_fp),
      .tgt_way           (tgt_way),
      .tgt_slot          (tgt_slot),
      .tgt_status        (tgt_status),
      .tgt_new           (tgt_new),
      .tgt_vv            (tgt_vv),
      .tgt_victim        (tgt_victim),
      .tgt_head          (tgt_head),
      .tgt_tail          (tgt_tail),
      .tgt_count         (tgt_count),
      .tgt_next          (replay_next),
      .tgt_next_create   (replay_next_create),
      .list_target       (list_target),
      .list_state        (list_state),
      .list_head         (list_head),
      .list_tail         (list_tail),
      .list_count        (list_count),
      .delete_view       (delete_view),
      .hit_vector        (hit_vector),
      .way_collision     (way_collision),
      .hit_way           (hit_way),
      .free_way          (free_way),
      .free_way_found    (free_way_found),
      .evict_way         (evict_way),
      .evict_found       (evict_found),
      .miss_match        (miss_match),
      .free_miss         (free_miss),
      .free_park         (free_park),
      .owner_fp_hit      (owner_fp_hit),
      .victim_fp_match   (victim_fp_match),
      .victim_match_index(victim_match_index),
      .free_victim       (free_victim),
      .free_victim_found (free_victim_found),
      .victim_probe_hit  (victim_probe_hit),
      .free_node         (free_node),
      .d_tag_we          (d_tag_we),
      .d_tag             (d_tag),
      .d_key_we          (d_key_we),
      .d_key_way         (d_key_way),
      .d_key             (d_key),
      .d_own_we          (d_own_we),
      .d_own             (d_own),
      .d_own_state       (d_own_state),
      .d_own_fp          (d_own_fp),
      .d_own_way         (d_own_way),
      .d_own_slot        (d_own_slot),
      .d_own_status      (d_own_status),
      .d_own_new         (d_own_new),
      .d_own_vv          (d_own_vv),
      .d_own_victim      (d_own_victim),
      .d_own_head        (d_own_head),
      .d_own_tail        (d_own_tail),
      .d_own_count       (d_own_count),
      .d_own_due         (d_own_due),
      .d_own_list        (d_own_list),
      .d_mkey_we         (d_mkey_we),
      .d_vic_we          (d_vic_we),
      .d_vic             (d_vic),
      .d_vic_state       (d_vic_state),
      .d_vic_fp          (d_vic_fp),
      .d_vic_slot        (d_vic_slot),
      .d_vic_key         (d_vic_key),
      .d_vic_lend        (d_vic_lend),
      .d_push            (d_push),
      .d_push_node       (d_push_node),
      .d_push_create     (d_push_create),
      .d_link            (d_link),
      .d_link_node       (d_link_node),
      .d_pop             (d_pop),
      .d_pop_node        (d_pop_node),
      .d_cmd             (d_cmd),
      .d_cmd_data        (d_cmd_data),
      .d_cmd_pool        (d_cmd_pool),
      .d_req             (d_req),
      .d_req_source      (d_req_source),
      .d_req_create      (d_req_create),
      .d_req_fp_hi       (d_req_fp_hi),
      .d_req_slot        (d_req_slot),
      .d_probe           (d_probe),
      .d_probe_hit       (d_probe_hit),
      .d_cnt             (d_cnt),
      .d_due_set         (d_due_set),
      .d_due_victim      (d_due_victim),
      .d_del_inc         (d_del_inc),
      .d_del_dec         (d_del_dec)
  );

  // ==========================================================================
  // L2 to L3 register
  // ==========================================================================
  always @(posedge clk) begin
    w_tag_we <= d_tag_we;
    w_tag <= d_tag;
    w_key_we <= d_key_we;
    w_key_way <= d_key_way;
    w_key <= d_key;
    w_own_we <= d_own_we;
    w_own <= d_own;
    w_own_state <= d_own_state;
    w_own_fp <= d_own_fp;
    w_own_way <= d_own_way;
    w_own_slot <= d_own_slot;
    w_own_status <= d_own_status;
    w_own_new <= d_own_new;
    w_own_vv <= d_own_vv;
    w_own_victim <= d_own_victim;
    w_own_head <= d_own_head;
    w_own_tail <= d_own_tail;
    w_own_count <= d_own_count;
    w_own_due <= d_own_due;
    w_own_list <= d_own_list;
    w_mkey_we <= d_mkey_we;
    w_vic_we <= d_vic_we;
    w_vic <= d_vic;
    w_vic_state <= d_vic_state;
    w_vic_fp <= d_vic_fp;
    w_vic_slot <= d_vic_slot;
    w_vic_key <= d_vic_key;
    w_vic_lend <= d_vic_lend;
    w_push <= d_push;
    w_push_node <= d_push_node;
    w_push_create <= d_push_create;
    w_link <= d_link;
    w_link_node <= d_link_node;
    w_pop <= d_pop;
    w_pop_node <= d_pop_node;
    w_cmd <= d_cmd;
    w_cmd_data <= d_cmd_data;
    w_cmd_pool <= d_cmd_pool;
    w_req <= d_req;
    w_req_source <= d_req_source;
    w_req_create <= d_req_create;
    w_req_fp_hi <= d_req_fp_hi;
    w_req_slot <= d_req_slot;
    w_probe <= d_probe;
    w_probe_hit <= d_probe_hit;
    w_cnt <= d_cnt;
    w_due_set <= d_due_set;
    w_due_victim <= d_due_victim;
    w_del_inc <= d_del_inc;
    w_del_dec <= d_del_dec;
    w_req_buckets <= owner_mkey[KEY_W+:2*BUCKET_W];
  end

endmodule
