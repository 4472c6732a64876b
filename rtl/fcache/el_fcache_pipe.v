// ============================================================================
// el_fcache_pipe.v : lookup pipeline over tags, keys and miss entries
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_pipe #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer PARKS = EL_FC_PARKS,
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
    parameter integer FCQ_W = EL_FCQ_W + (FLOW_W - EL_FLOW_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (MISS_W - EL_FC_MISS_W) + (SLOT_W - EL_SLOT_W) + ((FP_W - SET_W) - EL_FC_FP_HI_W),
    parameter integer FCP_W = EL_FCP_W + (SET_W - EL_CACHE_SET_W) + (WAY_W - EL_FC_WAY_W) +
        (OWNER_W - EL_FC_OWNER_W) + (SLOT_W - EL_SLOT_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (FP_W - EL_FP_W) + (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W),
    parameter integer FCF_W = EL_FCF_W + (FP_W - EL_FP_W) + (SLOT_W - EL_SLOT_W) +
        (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W)
) (
    input wire clk,
    input wire rst_n,

    // issued operation (L1)
    input wire             l1_valid,
    input wire [FCP_W-1:0] l1_op,

    // issue support
    output wire                     init_busy,
    output wire                     lookup_room,
    output wire                     node_room,
    output wire                     park_room,
    input  wire [ EL_FTQ_TAG_W-1:0] rsp_tag,
    input  wire [EL_FTQ_KIND_W-1:0] rsp_kind,
    output wire [        SET_W-1:0] rsp_set,
    output wire                     replay_valid,
    output wire [      OWNER_W-1:0] replay_owner,
    output wire [        SET_W-1:0] replay_set,
    output wire                     retry_valid,
    output wire [      OWNER_W-1:0] retry_owner,
    output wire [        SET_W-1:0] retry_set,

    // context commands
    output wire             cmd_valid,
    output wire [FCQ_W-1:0] cmd_data,

    // table requests
    output wire             req_valid,
    output wire [FCF_W-1:0] req_data,

    // victim buffer events from the context store
    input  wire                victim_ready_valid,
    input  wire [VICTIM_W-1:0] victim_ready_index,
    input  wire                victim_lent_clear,
    input  wire [VICTIM_W-1:0] victim_lent_index,
    output wire [ VICTIMS-1:0] victim_data_ready,
    input  wire                fill_read,
    input  wire [  MISS_W-1:0] fill_read_index,

    // probe answer
    output wire probe_rvalid,
    output wire probe_hit,

    output wire [2:0] ops_in_flight,
    output wire [2:0] cnt_inc,
    output wire       idle
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer FP_HI_W = FP_W - SET_W;
  localparam integer PARK_COUNT_W = $clog2(PARKS + 1);
  localparam integer MISS_COUNT_W = $clog2(MISSES + 1);
  localparam integer NODE_COUNT_W = $clog2(NODES + 1);

  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;
  localparam integer VICTIM_SHIFT = VICTIM_W - EL_FC_VICTIM_W;
  localparam integer KEY_SHIFT = KEY_W - EL_KEY_W;
  localparam integer BUCKET_SHIFT = BUCKET_W - EL_BUCKET_W;

  localparam integer FCT_W = EL_FCT_W + OWNER_SHIFT + FP_HI_SHIFT + SLOT_SHIFT;
  localparam integer FCQ_FROM_VICT = EL_FCQ_FROM_VICT + FLOW_SHIFT + VICTIM_SHIFT;
  localparam integer FCQ_SRC_LSB = EL_FCQ_SRC_LSB + FLOW_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_OWNER_LSB = EL_FCP_OWNER_LSB + SET_SHIFT + WAY_SHIFT;
  localparam integer FCP_KEY_LSB = EL_FCP_KEY_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_B1_LSB = EL_FCP_B1_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT;
  localparam integer FCP_B2_LSB = EL_FCP_B2_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT + BUCKET_SHIFT;
  localparam integer FCP_FP_LSB = EL_FCP_FP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer RANK_LSB = WAYS * FCT_W;
  localparam integer SET_WORD_W = RANK_LSB + 2 * WAYS;
  localparam integer DELETE_W = $clog2(DELETES + 1);
  localparam integer MKEY_W = KEY_W + 2 * BUCKET_W;

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  reg                 l2_valid;
  reg  [   FCP_W-1:0] l2_op;
  reg                 l3_valid;
  // L3 uses the set, owner, key and record of the operation only
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   FCP_W-1:0] l3_op;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [EL_FCO_W-1:0] l1_kind = l1_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [   SET_W-1:0] l1_set = l1_op[EL_FCP_SET_LSB+:SET_W];
  wire [EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [   SET_W-1:0] l2_set = l2_op[EL_FCP_SET_LSB+:SET_W];
  wire [ OWNER_W-1:0] l2_owner = l2_op[FCP_OWNER_LSB+:OWNER_W];
  wire [   SET_W-1:0] l3_set = l3_op[EL_FCP_SET_LSB+:SET_W];
  wire [   KEY_W-1:0] l2_key = l2_op[FCP_KEY_LSB+:KEY_W];
  wire [    FP_W-1:0] l2_fp = l2_op[FCP_FP_LSB+:FP_W];
  wire [   KEY_W-1:0] l3_key_op = l3_op[FCP_KEY_LSB+:KEY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid <= 1'b0;
      l3_valid <= 1'b0;
    end else begin
      l2_valid <= l1_valid;
      l3_valid <= l2_valid;
    end
  end

  always @(posedge clk) begin
    l2_op <= l1_op;
    l3_op <= l2_op;
  end

  // ==========================================================================
  // L3 write record
  // ==========================================================================
  wire                  w_tag_we;
  wire [SET_WORD_W-1:0] w_tag;
  wire                  w_key_we;
  wire [     WAY_W-1:0] w_key_way;
  wire [     KEY_W-1:0] w_key;
  wire                  w_own_we;
  wire [   OWNER_W-1:0] w_own;
  wire [  EL_FCM_W-1:0] w_own_state;
  wire [      FP_W-1:0] w_own_fp;
  wire [     WAY_W-1:0] w_own_way;
  wire [    SLOT_W-1:0] w_own_slot;
  wire [  EL_LKS_W-1:0] w_own_status;
  wire                  w_own_new;
  wire                  w_own_vv;
  wire [  VICTIM_W-1:0] w_own_victim;
  wire [    NODE_W-1:0] w_own_head;
  wire [    NODE_W-1:0] w_own_tail;
  wire [   COUNT_W-1:0] w_own_count;
  wire                  w_own_due;
  wire                  w_own_list;
  wire                  w_mkey_we;
  wire                  w_vic_we;
  wire [  VICTIM_W-1:0] w_vic;
  wire [           1:0] w_vic_state;
  wire [      FP_W-1:0] w_vic_fp;
  wire [    SLOT_W-1:0] w_vic_slot;
  wire [     KEY_W-1:0] w_vic_key;
  wire                  w_vic_lend;
  wire                  w_push;
  wire [    NODE_W-1:0] w_push_node;
  wire                  w_push_create;
  wire                  w_link;
  wire [    NODE_W-1:0] w_link_node;
  wire                  w_pop;
  wire [    NODE_W-1:0] w_pop_node;
  wire                  w_cmd;
  wire [     FCQ_W-1:0] w_cmd_data;
  wire                  w_cmd_pool;
  wire                  w_req;
  wire [  EL_FCG_W-1:0] w_req_source;
  wire                  w_req_create;
  wire [   FP_HI_W-1:0] w_req_fp_hi;
  wire [    SLOT_W-1:0] w_req_slot;
  wire [2*BUCKET_W-1:0] w_req_buckets;
  wire                  w_probe;
  wire                  w_probe_hit;
  wire [           2:0] w_cnt;
  wire                  w_due_set;
  wire                  w_due_victim;
  wire                  w_del_inc;
  wire                  w_del_dec;


  // ==========================================================================
  // Tag and key RAMs with their L2 views
  // ==========================================================================
  wire [SET_WORD_W-1:0] tag_view;
  wire [WAYS*KEY_W-1:0] key_view_flat;
  wire [      WAYS-1:0] way_key_equal;
  wire [      WAYS-1:0] way_fp_equal;

  el_fcache_tags #(
      .OWNER_W(OWNER_W),
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .SET_W  (SET_W),
      .FP_W   (FP_W),
      .SLOT_W (SLOT_W),
      .KEY_W  (KEY_W)
  ) u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (init_busy),
      .l1_valid     (l1_valid),
      .l1_set       (l1_set),
      .l2_set       (l2_set),
      .l2_key       (l2_key),
      .l2_fp_hi     (l2_fp[FP_W-1:SET_W]),
      .l3_valid     (l3_valid),
      .l3_set       (l3_set),
      .w_tag_we     (w_tag_we),
      .w_tag        (w_tag),
      .w_key_we     (w_key_we),
      .w_key_way    (w_key_way),
      .w_key        (w_key),
      .tag_view     (tag_view),
      .key_view     (key_view_flat),
      .way_key_equal(way_key_equal),
      .way_fp_equal (way_fp_equal)
  );

  // ==========================================================================
  // Owner, victim and node storage with its L2 views
  // ==========================================================================
  wire [OWNERS*EL_FCM_W-1:0] view_state;
  wire [OWNERS*FP_W-1:0] view_fp;
  wire [OWNERS*WAY_W-1:0] view_way;
  wire [OWNERS*SLOT_W-1:0] view_slot;
  wire [OWNERS*EL_LKS_W-1:0] view_status;
  wire [OWNERS-1:0] view_new;
  wire [OWNERS-1:0] view_vv;
  wire [OWNERS*VICTIM_W-1:0] view_victim;
  wire [OWNERS*NODE_W-1:0] view_head;
  wire [OWNERS*NODE_W-1:0] view_tail;
  wire [OWNERS*COUNT_W-1:0] view_count;
  wire [VICTIMS*2-1:0] vview_state;
  wire [VICTIMS-1:0] vview_lent;
  wire [NODES-1:0] node_free_view;
  wire [NODE_W-1:0] replay_next;
  wire replay_next_create;
  wire [DELETE_W-1:0] delete_view;
  wire [MISSES-1:0] miss_lent_view;
  wire [OWNERS-1:0] own_busy;
  wire [OWNERS-1:0] own_held_due;
  wire [OWNERS-1:0] own_replay;
  wire [OWNERS*SET_W-1:0] own_set;
  wire [MISSES-1:0] own_fp_match_l1;
  wire [VICTIMS-1:0] victim_fp_match_l1;
  wire [OWNERS-1:0] owner_fp_equal;
  wire [VICTIMS-1:0] victim_fp_equal;
  wire [NODE_COUNT_W-1:0] free_nodes;
  wire [MISS_COUNT_W-1:0] free_misses;
  wire [PARK_COUNT_W-1:0] free_parks;

  // a victim freed while a fill was deciding in L2 is seen again one cycle late
  reg lent_clear_late;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lent_clear_late <= 1'b0;
    else lent_clear_late <= victim_lent_clear;
  end

  wire retry_take_l1 = l1_valid && (l1_kind == EL_FCO_RETRY);

  el_fcache_own #(
      .MISSES  (MISSES),
      .PARKS   (PARKS),
      .OWNERS  (OWNERS),
      .VICTIMS (VICTIMS),
      .NODES   (NODES),
      .OWNER_W (OWNER_W),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .NODE_W  (NODE_W),
      .COUNT_W (COUNT_W),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .DELETES (DELETES)
  ) u_own (
      .clk(clk),
      .rst_n(rst_n),
      .we(l3_valid && w_own_we),
      .w_index(w_own),
      .w_state(w_own_state),
      .w_fp(w_own_fp),
      .w_way(w_own_way),
      .w_slot(w_own_slot),
      .w_status(w_own_status),
      .w_new(w_own_new),
      .w_vv(w_own_vv),
      .w_victim(w_own_victim),
      .w_head(w_own_head),
      .w_tail(w_own_tail),
      .w_count(w_own_count),
      .w_due(w_own_due),
      .w_list(w_own_list),
      .due_set(l3_valid && w_due_set),
      .due_set_index(l3_set),
      .due_all((l3_valid && w_due_victim) || victim_lent_clear || lent_clear_late),
      .retry_taken(retry_take_l1),
      .retry_taken_index(l1_op[FCP_OWNER_LSB+:OWNER_W]),
      .vic_we(l3_valid && w_vic_we),
      .vic_index(w_vic),
      .vic_state(w_vic_state),
      .vic_fp(w_vic_fp),
      .vic_lend(w_vic_lend),
      .victim_ready_valid(victim_ready_valid),
      .victim_ready_index(victim_ready_index),
      .victim_lent_clear(victim_lent_clear),
      .victim_lent_index(victim_lent_index),
      .victim_data_ready(victim_data_ready),
      .push(l3_valid && w_push),
      .push_node(w_push_node),
      .push_create(w_push_create),
      .link(l3_valid && w_link),
      .link_node(w_link_node),
      .pop(l3_valid && w_pop),
      .pop_node(w_pop_node),
      .miss_lend         (l3_valid && w_cmd && !w_cmd_data[FCQ_FROM_VICT] &&
                          (w_cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] == EL_FCC_INSTALL)),
      .miss_lend_index(w_cmd_data[FCQ_SRC_LSB+:MISS_W]),
      .fill_read(fill_read),
      .fill_read_index(fill_read_index),
      .miss_lent_view(miss_lent_view),
      .del_inc(l3_valid && w_del_inc),
      .del_dec(l3_valid && w_del_dec),
      .l1_fp(l1_op[FCP_FP_LSB+:FP_W]),
      .l1_fp_match(own_fp_match_l1),
      .l1_victim_match(victim_fp_match_l1),
      .l2_fp(l2_fp),
      .l2_owner_fp_equal(owner_fp_equal),
      .l2_victim_fp_equal(victim_fp_equal),
      .view_state(view_state),
      .view_fp(view_fp),
      .view_way(view_way),
      .view_slot(view_slot),
      .view_status(view_status),
      .view_new(view_new),
      .view_vv(view_vv),
      .view_victim(view_victim),
      .view_head(view_head),
      .view_tail(view_tail),
      .view_count(view_count),
      .vview_state(vview_state),
      .vview_lent(vview_lent),
      .node_free_view(node_free_view),
      .l1_owner(l1_op[FCP_OWNER_LSB+:OWNER_W]),
      .replay_next(replay_next),
      .replay_next_create(replay_next_create),
      .delete_view(delete_view),
      .own_busy(own_busy),
      .own_held_due(own_held_due),
      .own_replay(own_replay),
      .own_set(own_set),
      .free_nodes(free_nodes),
      .free_misses(free_misses),
      .free_parks(free_parks)
  );


  // ==========================================================================
  // Miss-entry and victim keys
  // ==========================================================================
  wire l3_vkey_we = l3_valid && w_vic_we && (w_vic_state == EL_FCV_WRITING);
  wire [MKEY_W-1:0] l3_mkey = {l3_op[FCP_B2_LSB+:BUCKET_W], l3_op[FCP_B1_LSB+:BUCKET_W], l3_key_op};
  wire miss_key_equal;
  wire victim_key_equal;
  wire [SLOT_W-1:0] victim_slot;
  wire [MKEY_W-1:0] owner_mkey;
  wire [MISS_W-1:0] miss_match_index;
  wire [VICTIM_W-1:0] victim_match_index;

  el_fcache_keys #(
      .MISSES  (MISSES),
      .VICTIMS (VICTIMS),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W)
  ) u_keys (
      .clk               (clk),
      .rst_n             (rst_n),
      .l1_valid          (l1_valid),
      .l1_lookup         (l1_kind == EL_FCO_LOOKUP),
      .l1_owner          (l1_op[FCP_OWNER_LSB+:MISS_W]),
      .l1_miss_match     (own_fp_match_l1),
      .l1_victim_match   (victim_fp_match_l1),
      .l2_key            (l2_key),
      .l2_owner          (l2_owner[MISS_W-1:0]),
      .miss_match_index  (miss_match_index),
      .victim_match_index(victim_match_index),
      .miss_key_equal    (miss_key_equal),
      .victim_key_equal  (victim_key_equal),
      .victim_slot       (victim_slot),
      .owner_mkey        (owner_mkey),
      .mkey_we           (l3_valid && w_mkey_we),
      .mkey_index        (w_own[MISS_W-1:0]),
      .mkey_data         (l3_mkey),
      .vkey_we           (l3_vkey_we),
      .vkey_index        (w_vic),
      .vkey_data         ({w_vic_slot, w_vic_key})
  );

  // ==========================================================================
  // L2 search, owner targets and decision
  // ==========================================================================
  el_fcache_l2 #(
      .MISSES  (MISSES),
      .OWNERS  (OWNERS),
      .VICTIMS (VICTIMS),
      .NODES   (NODES),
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
  ) u_l2 (
      .clk               (clk),
      .l2_valid          (l2_valid),
      .l2_op             (l2_op),
      .tag_view          (tag_view),
      .key_view          (key_view_flat),
      .way_key_equal     (way_key_equal),
      .way_fp_equal      (way_fp_equal),
      .view_state        (view_state),
      .view_fp           (view_fp),
      .view_way          (view_way),
      .view_slot         (view_slot),
      .view_status       (view_status),
      .view_new          (view_new),
      .view_vv           (view_vv),
      .view_victim       (view_victim),
      .view_head         (view_head),
      .view_tail         (view_tail),
      .view_count        (view_count),
      .replay_next       (replay_next),
      .replay_next_create(replay_next_create),
      .delete_view       (delete_view),
      .owner_fp_equal    (owner_fp_equal),
      .miss_lent_view    (miss_lent_view),
      .vview_state       (vview_state),
      .victim_fp_equal   (victim_fp_equal),
      .vview_lent        (vview_lent),
      .node_free_view    (node_free_view),
      .miss_match_index  (miss_match_index),
      .victim_match_index(victim_match_index),
      .miss_key_equal    (miss_key_equal),
      .victim_key_equal  (victim_key_equal),
      .victim_slot       (victim_slot),
      .owner_mkey        (owner_mkey),
      .w_tag_we          (w_tag_we),
      .w_tag             (w_tag),
      .w_key_we          (w_key_we),
      .w_key_way         (w_key_way),
      .w_key             (w_key),
      .w_own_we          (w_own_we),
      .w_own             (w_own),
      .w_own_state       (w_own_state),
      .w_own_fp          (w_own_fp),
      .w_own_way         (w_own_way),
      .w_own_slot        (w_own_slot),
      .w_own_status      (w_own_status),
      .w_own_new         (w_own_new),
      .w_own_vv          (w_own_vv),
      .w_own_victim      (w_own_victim),
      .w_own_head        (w_own_head),
      .w_own_tail        (w_own_tail),
      .w_own_count       (w_own_count),
      .w_own_due         (w_own_due),
      .w_own_list        (w_own_list),
      .w_mkey_we         (w_mkey_we),
      .w_vic_we          (w_vic_we),
      .w_vic             (w_vic),
      .w_vic_state       (w_vic_state),
      .w_vic_fp          (w_vic_fp),
      .w_vic_slot        (w_vic_slot),
      .w_vic_key         (w_vic_key),
      .w_vic_lend        (w_vic_lend),
      .w_push            (w_push),
      .w_push_node       (w_push_node),
      .w_push_create     (w_push_create),
      .w_link            (w_link),
      .w_link_node       (w_link_node),
      .w_pop             (w_pop),
      .w_pop_node        (w_pop_node),
      .w_cmd             (w_cmd),
      .w_cmd_data        (w_cmd_data),
      .w_cmd_pool        (w_cmd_pool),
      .w_req             (w_req),
      .w_req_source      (w_req_source),
      .w_req_create      (w_req_create),
      .w_req_fp_hi       (w_req_fp_hi),
      .w_req_slot        (w_req_slot),
      .w_probe           (w_probe),
      .w_probe_hit       (w_probe_hit),
      .w_cnt             (w_cnt),
      .w_due_set         (w_due_set),
      .w_due_victim      (w_due_victim),
      .w_del_inc         (w_del_inc),
      .w_del_dec         (w_del_dec),
      .w_req_buckets     (w_req_buckets)
  );

  // ==========================================================================
  // L3 records toward the queues
  // ==========================================================================
  el_fcache_records #(
      .NODES   (NODES),
      .OWNER_W (OWNER_W),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .NODE_W  (NODE_W),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W),
      .FLOW_W  (FLOW_W)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .replay_read  (l2_valid && (l2_kind == EL_FCO_REPLAY)),
      .replay_head  (view_head[l2_owner*NODE_W+:NODE_W]),
      .l3_valid     (l3_valid),
      .l3_op        (l3_op),
      .w_push       (w_push),
      .w_push_node  (w_push_node),
      .w_cmd        (w_cmd),
      .w_cmd_data   (w_cmd_data),
      .w_cmd_pool   (w_cmd_pool),
      .w_req        (w_req),
      .w_req_source (w_req_source),
      .w_req_create (w_req_create),
      .w_req_fp_hi  (w_req_fp_hi),
      .w_req_slot   (w_req_slot),
      .w_req_buckets(w_req_buckets),
      .w_own        (w_own),
      .w_own_fp     (w_own_fp),
      .w_key        (w_key),
      .w_vic        (w_vic),
      .w_vic_fp     (w_vic_fp),
      .w_vic_slot   (w_vic_slot),
      .w_probe      (w_probe),
      .w_probe_hit  (w_probe_hit),
      .w_cnt        (w_cnt),
      .cmd_valid    (cmd_valid),
      .cmd_data     (cmd_data),
      .req_valid    (req_valid),
      .req_data     (req_data),
      .probe_rvalid (probe_rvalid),
      .probe_hit    (probe_hit),
      .cnt_inc      (cnt_inc)
  );

  // ==========================================================================
  // Issue support
  // ==========================================================================
  el_fcache_credit #(
      .MISSES  (MISSES),
      .PARKS   (PARKS),
      .OWNERS  (OWNERS),
      .NODES   (NODES),
      .OWNER_W (OWNER_W),
      .VICTIM_W(VICTIM_W),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W),
      .FLOW_W  (FLOW_W)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .l1_valid     (l1_valid),
      .l1_op        (l1_op),
      .l2_valid     (l2_valid),
      .l2_op        (l2_op),
      .l3_valid     (l3_valid),
      .l3_op        (l3_op),
      .cmd_valid    (cmd_valid),
      .own_held_due (own_held_due),
      .own_replay   (own_replay),
      .own_set      (own_set),
      .free_nodes   (free_nodes),
      .free_misses  (free_misses),
      .free_parks   (free_parks),
      .rsp_tag      (rsp_tag),
      .rsp_kind     (rsp_kind),
      .rsp_set      (rsp_set),
      .lookup_room  (lookup_room),
      .node_room    (node_room),
      .park_room    (park_room),
      .replay_valid (replay_valid),
      .replay_owner (replay_owner),
      .replay_set   (replay_set),
      .retry_valid  (retry_valid),
      .retry_owner  (retry_owner),
      .retry_set    (retry_set),
      .ops_in_flight(ops_in_flight)
  );

  assign idle = !init_busy && !l1_valid && !l2_valid && !l3_valid && !(|own_busy) &&
      (vview_state == {(2 * VICTIMS) {1'b0}}) && (delete_view == {DELETE_W{1'b0}}) &&
      !cmd_valid && !req_valid;

endmodule
