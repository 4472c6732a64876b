// ============================================================================
// el_fcache_decide.v : lookup pipeline decision in L2
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_decide #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer VICTIMS = EL_FC_VICTIMS,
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
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer FCQ_W = EL_FCQ_W + (FLOW_W - EL_FLOW_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (MISS_W - EL_FC_MISS_W) + (SLOT_W - EL_SLOT_W) + (FP_HI_W - EL_FC_FP_HI_W),
    parameter integer FCP_W = EL_FCP_W + (SET_W - EL_CACHE_SET_W) + (WAY_W - EL_FC_WAY_W) +
        (OWNER_W - EL_FC_OWNER_W) + (SLOT_W - EL_SLOT_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (FP_W - EL_FP_W) + (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W),
    parameter integer SET_WORD_W = WAYS * (EL_FCT_W + 2 + (OWNER_W - EL_FC_OWNER_W) +
        (FP_HI_W - EL_FC_FP_HI_W) + (SLOT_W - EL_SLOT_W))
) (
    // operation in L2
    input wire             l2_valid,
    input wire [FCP_W-1:0] l2_op,

    // way fields and keys of the set
    input wire [             WAYS-1:0] way_valid,
    input wire [             WAYS-1:0] way_parked,
    input wire [             WAYS-1:0] way_closing,
    input wire [             WAYS-1:0] way_deleting,
    input wire [             WAYS-1:0] way_attached,
    input wire [             WAYS-1:0] way_aged,
    input wire [     WAYS*OWNER_W-1:0] way_owner,
    input wire [     WAYS*FP_HI_W-1:0] way_fp,
    input wire [      WAYS*SLOT_W-1:0] way_slot,
    input wire [WAYS*EL_FC_PINS_W-1:0] way_pins,
    input wire [           2*WAYS-1:0] way_ranks,
    input wire [       WAYS*KEY_W-1:0] key_view,

    // miss-entry and victim keys
    input wire              miss_key_equal,
    input wire              victim_key_equal,
    input wire [SLOT_W-1:0] victim_slot,
    input wire [ KEY_W-1:0] owner_key,

    // owner the operation names and owner whose list it joins
    input wire [ OWNER_W-1:0] target,
    input wire [EL_FCM_W-1:0] tgt_state,
    input wire [    FP_W-1:0] tgt_fp,
    input wire [   WAY_W-1:0] tgt_way,
    input wire [  SLOT_W-1:0] tgt_slot,
    input wire [EL_LKS_W-1:0] tgt_status,
    input wire                tgt_new,
    input wire                tgt_vv,
    input wire [VICTIM_W-1:0] tgt_victim,
    input wire [  NODE_W-1:0] tgt_head,
    input wire [  NODE_W-1:0] tgt_tail,
    input wire [ COUNT_W-1:0] tgt_count,
    input wire [  NODE_W-1:0] tgt_next,
    input wire                tgt_next_create,
    input wire [ OWNER_W-1:0] list_target,
    input wire [EL_FCM_W-1:0] list_state,
    input wire [  NODE_W-1:0] list_head,
    input wire [  NODE_W-1:0] list_tail,
    input wire [ COUNT_W-1:0] list_count,
    input wire [DELETE_W-1:0] delete_view,

    // search results
    input wire [    WAYS-1:0] hit_vector,
    input wire                way_collision,
    input wire [   WAY_W-1:0] hit_way,
    input wire [   WAY_W-1:0] free_way,
    input wire                free_way_found,
    input wire [   WAY_W-1:0] evict_way,
    input wire                evict_found,
    input wire [  MISSES-1:0] miss_match,
    input wire [  MISS_W-1:0] free_miss,
    input wire [ OWNER_W-1:0] free_park,
    input wire                owner_fp_hit,
    input wire [ VICTIMS-1:0] victim_fp_match,
    input wire [VICTIM_W-1:0] victim_match_index,
    input wire [VICTIM_W-1:0] free_victim,
    input wire                free_victim_found,
    input wire                victim_probe_hit,
    input wire [  NODE_W-1:0] free_node,

    // decided writes
    output reg                  d_tag_we,
    output reg [SET_WORD_W-1:0] d_tag,
    output reg                  d_key_we,
    output reg [     WAY_W-1:0] d_key_way,
    output reg [     KEY_W-1:0] d_key,
    output reg                  d_own_we,
    output reg [   OWNER_W-1:0] d_own,
    output reg [  EL_FCM_W-1:0] d_own_state,
    output reg [      FP_W-1:0] d_own_fp,
    output reg [     WAY_W-1:0] d_own_way,
    output reg [    SLOT_W-1:0] d_own_slot,
    output reg [  EL_LKS_W-1:0] d_own_status,
    output reg                  d_own_new,
    output reg                  d_own_vv,
    output reg [  VICTIM_W-1:0] d_own_victim,
    output reg [    NODE_W-1:0] d_own_head,
    output reg [    NODE_W-1:0] d_own_tail,
    output reg [   COUNT_W-1:0] d_own_count,
    output reg                  d_own_due,
    output reg                  d_own_list,
    output reg                  d_mkey_we,
    output reg                  d_vic_we,
    output reg [  VICTIM_W-1:0] d_vic,
    output reg [           1:0] d_vic_state,
    output reg [      FP_W-1:0] d_vic_fp,
    output reg [    SLOT_W-1:0] d_vic_slot,
    output reg [     KEY_W-1:0] d_vic_key,
    output reg                  d_vic_lend,
    output reg                  d_push,
    output reg [    NODE_W-1:0] d_push_node,
    output reg                  d_push_create,
    output reg                  d_link,
    output reg [    NODE_W-1:0] d_link_node,
    output reg                  d_pop,
    output reg [    NODE_W-1:0] d_pop_node,
    output reg                  d_cmd,
    output reg [     FCQ_W-1:0] d_cmd_data,
    output reg                  d_cmd_pool,
    output reg                  d_req,
    output reg [  EL_FCG_W-1:0] d_req_source,
    output reg                  d_req_create,
    output reg [   FP_HI_W-1:0] d_req_fp_hi,
    output reg [    SLOT_W-1:0] d_req_slot,
    output reg                  d_probe,
    output reg                  d_probe_hit,
    output reg [           2:0] d_cnt,
    output reg                  d_due_set,
    output reg                  d_due_victim,
    output reg                  d_del_inc,
    output reg                  d_del_dec
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;
  localparam integer VICTIM_SHIFT = VICTIM_W - EL_FC_VICTIM_W;
  localparam integer MISS_SHIFT = MISS_W - EL_FC_MISS_W;
  localparam integer KEY_SHIFT = KEY_W - EL_KEY_W;
  localparam integer BUCKET_SHIFT = BUCKET_W - EL_BUCKET_W;

  localparam integer FCT_W = EL_FCT_W + OWNER_SHIFT + FP_HI_SHIFT + SLOT_SHIFT;
  localparam integer FCQ_STATUS_LSB = EL_FCQ_STATUS_LSB + FLOW_SHIFT;
  localparam integer FCQ_EVICT = EL_FCQ_EVICT + FLOW_SHIFT;
  localparam integer FCQ_VICTIM_LSB = EL_FCQ_VICTIM_LSB + FLOW_SHIFT;
  localparam integer FCQ_FROM_VICT = EL_FCQ_FROM_VICT + FLOW_SHIFT + VICTIM_SHIFT;
  localparam integer FCQ_SRC_LSB = EL_FCQ_SRC_LSB + FLOW_SHIFT + VICTIM_SHIFT;
  localparam integer FCQ_SLOT_LSB = EL_FCQ_SLOT_LSB + FLOW_SHIFT + VICTIM_SHIFT + MISS_SHIFT;
  localparam integer FCQ_FP_LSB = EL_FCQ_FP_LSB + FLOW_SHIFT + VICTIM_SHIFT + MISS_SHIFT +
      SLOT_SHIFT;
  localparam integer FCP_WAY_LSB = EL_FCP_WAY_LSB + SET_SHIFT;
  localparam integer FCP_PORTOP_LSB = EL_FCP_PORTOP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;
  localparam integer FCP_STATUS_LSB = EL_FCP_STATUS_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;
  localparam integer FCP_SLOT_LSB = EL_FCP_SLOT_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;
  localparam integer FCP_VICTIM_LSB = EL_FCP_VICTIM_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT;
  localparam integer FCP_CREATE = EL_FCP_CREATE + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT;
  localparam integer FCP_KEY_LSB = EL_FCP_KEY_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_FP_LSB = EL_FCP_FP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer RANK_LSB = WAYS * FCT_W;

  // ==========================================================================
  // Operation fields
  // ==========================================================================
  wire [EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [SET_W-1:0] l2_set = l2_op[EL_FCP_SET_LSB+:SET_W];
  wire [WAY_W-1:0] l2_way = l2_op[FCP_WAY_LSB+:WAY_W];
  wire [EL_FCOP_W-1:0] l2_portop = l2_op[FCP_PORTOP_LSB+:EL_FCOP_W];
  wire [EL_LKS_W-1:0] l2_status = l2_op[FCP_STATUS_LSB+:EL_LKS_W];
  wire [SLOT_W-1:0] l2_slot = l2_op[FCP_SLOT_LSB+:SLOT_W];
  wire [VICTIM_W-1:0] l2_victim = l2_op[FCP_VICTIM_LSB+:VICTIM_W];
  wire [KEY_W-1:0] l2_key = l2_op[FCP_KEY_LSB+:KEY_W];
  wire [FP_W-1:0] l2_fp = l2_op[FCP_FP_LSB+:FP_W];
  wire [FP_HI_W-1:0] l2_fp_hi = l2_fp[FP_W-1:SET_W];
  // the record itself joins the command or the wait list in L3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FCP_W-1:0] unused_op = l2_op;
  /* verilator lint_on UNUSEDSIGNAL */

  // fields of one way
  function automatic [OWNER_W-1:0] owner_of(input [WAY_W-1:0] way);
    owner_of = way_owner[way*OWNER_W+:OWNER_W];
  endfunction

  function automatic [FP_HI_W-1:0] fp_of(input [WAY_W-1:0] way);
    fp_of = way_fp[way*FP_HI_W+:FP_HI_W];
  endfunction

  function automatic [SLOT_W-1:0] slot_of(input [WAY_W-1:0] way);
    slot_of = way_slot[way*SLOT_W+:SLOT_W];
  endfunction

  function automatic [EL_FC_PINS_W-1:0] pins_of(input [WAY_W-1:0] way);
    pins_of = way_pins[way*EL_FC_PINS_W+:EL_FC_PINS_W];
  endfunction

  // ways holding a probed slot
  wire [WAYS-1:0] way_slot_hit;
  genvar slot_way;
  generate
    for (slot_way = 0; slot_way < WAYS; slot_way = slot_way + 1) begin : g_slot_hit
      assign way_slot_hit[slot_way] = way_valid[slot_way] &&
          (way_slot[slot_way*SLOT_W+:SLOT_W] == l2_slot);
    end
  endgenerate

  function automatic [2*WAYS-1:0] rank_touch(input [2*WAYS-1:0] ranks, input [WAY_W-1:0] way);
    integer rank_index;
    reg [1:0] rank_old;
    begin
      rank_old = ranks[way*2+:2];
      for (rank_index = 0; rank_index < WAYS; rank_index = rank_index + 1) begin
        if (rank_index[WAY_W-1:0] == way) rank_touch[rank_index*2+:2] = 2'd0;
        else if (ranks[rank_index*2+:2] < rank_old)
          rank_touch[rank_index*2+:2] = ranks[rank_index*2+:2] + 2'd1;
        else rank_touch[rank_index*2+:2] = ranks[rank_index*2+:2];
      end
    end
  endfunction

  wire victim_take = (|victim_fp_match) && victim_key_equal;

  // Cause of a refusal
  wire l2_answer_error = (l2_status == EL_LKS_FULL) &&
      (l2_slot[EL_FCD_CAUSE_LSB+:EL_FCD_CAUSE_W] == EL_FTQ_FULL_ERROR[EL_FCD_CAUSE_W-1:0]);
  wire tgt_error = (tgt_status == EL_LKS_FULL) &&
      (tgt_slot[EL_FCD_CAUSE_LSB+:EL_FCD_CAUSE_W] == EL_FTQ_FULL_ERROR[EL_FCD_CAUSE_W-1:0]);
  reg [FLOW_W-1:0] refused_flow;
  always @* begin
    refused_flow = {FLOW_W{1'b0}};
    refused_flow[EL_FCD_CAUSE_LSB+:EL_FCD_CAUSE_W] = tgt_error ?
        EL_FTQ_FULL_ERROR[EL_FCD_CAUSE_W-1:0] : EL_FTQ_FULL_REFUSED[EL_FCD_CAUSE_W-1:0];
  end

  // ==========================================================================
  // Records
  // ==========================================================================
  // The packet field is filled in L3 from the operation or the wait list.
  function automatic [FCQ_W-1:0] make_cmd(
      input [EL_FCC_W-1:0] kind, input [FLOW_W-1:0] flow, input [EL_LKS_W-1:0] status, input evict,
      input [VICTIM_W-1:0] victim, input from_victim, input [MISS_W-1:0] source,
      input [SLOT_W-1:0] slot, input [FP_HI_W-1:0] fp_hi);
    begin
      make_cmd = {FCQ_W{1'b0}};
      make_cmd[EL_FCQ_KIND_LSB+:EL_FCC_W] = kind;
      make_cmd[EL_FCQ_FLOW_LSB+:FLOW_W] = flow;
      make_cmd[FCQ_STATUS_LSB+:EL_LKS_W] = status;
      make_cmd[FCQ_EVICT] = evict;
      make_cmd[FCQ_VICTIM_LSB+:VICTIM_W] = victim;
      make_cmd[FCQ_FROM_VICT] = from_victim;
      make_cmd[FCQ_SRC_LSB+:MISS_W] = source;
      make_cmd[FCQ_SLOT_LSB+:SLOT_W] = slot;
      make_cmd[FCQ_FP_LSB+:FP_HI_W] = fp_hi;
    end
  endfunction

  function automatic [FCQ_W-1:0] deliver_cmd(input [FLOW_W-1:0] flow, input [EL_LKS_W-1:0] status);
    deliver_cmd = make_cmd(
        EL_FCC_DELIVER,
        flow,
        status,
        1'b0,
        {VICTIM_W{1'b0}},
        1'b0,
        {MISS_W{1'b0}},
        {SLOT_W{1'b0}},
        {FP_HI_W{1'b0}}
    );
  endfunction

  // ==========================================================================
  // Per-way updates
  // ==========================================================================
  // pin counts and recency ranks for each way the operation may touch
  reg [EL_FC_PINS_W-1:0] pins_up[0:WAYS-1];
  reg [2*WAYS-1:0] ranks_touched[0:WAYS-1];
  integer touch_way;
  always @* begin
    for (touch_way = 0; touch_way < WAYS; touch_way = touch_way + 1) begin
      pins_up[touch_way] = pins_of(touch_way[WAY_W-1:0]) + 1'b1;
      ranks_touched[touch_way] = rank_touch(way_ranks, touch_way[WAY_W-1:0]);
    end
  end

  // ==========================================================================
  // L2 decision
  // ==========================================================================
  reg [WAYS-1:0] n_valid;
  reg [WAYS-1:0] n_parked;
  reg [WAYS-1:0] n_closing;
  reg [WAYS-1:0] n_deleting;
  reg [WAYS-1:0] n_attached;
  reg [WAYS-1:0] n_aged;
  reg [OWNER_W-1:0] n_owner[0:WAYS-1];
  reg [FP_HI_W-1:0] n_fp[0:WAYS-1];
  reg [SLOT_W-1:0] n_slot[0:WAYS-1];
  reg [EL_FC_PINS_W-1:0] n_pins[0:WAYS-1];
  reg [2*WAYS-1:0] n_ranks;

  reg [FLOW_W-1:0] l2_handle;
  reg [WAY_W-1:0] install_way;
  reg install_evict;
  reg install_ok;
  reg [SLOT_W-1:0] install_slot;
  reg install_new;
  reg delete_ok;
  integer build_way;

  // push the operation's record onto the list of the owner it joins
  task automatic list_push;
    begin
      d_push        = 1'b1;
      d_push_node   = free_node;
      d_push_create = l2_op[FCP_CREATE];
      d_link        = list_count != {COUNT_W{1'b0}};
      d_link_node   = list_tail;
      d_own_we      = 1'b1;
      d_own_list    = 1'b1;
      d_own         = list_target;
      d_own_state   = list_state;
      d_own_head    = (list_count == {COUNT_W{1'b0}}) ? free_node : list_head;
      d_own_tail    = free_node;
      d_own_count   = list_count + 1'b1;
    end
  endtask

  always @* begin
    // defaults: nothing written
    for (build_way = 0; build_way < WAYS; build_way = build_way + 1) begin
      n_valid[build_way]    = way_valid[build_way];
      n_parked[build_way]   = way_parked[build_way];
      n_closing[build_way]  = way_closing[build_way];
      n_deleting[build_way] = way_deleting[build_way];
      n_attached[build_way] = way_attached[build_way];
      n_aged[build_way]     = way_aged[build_way];
      n_owner[build_way]    = owner_of(build_way[WAY_W-1:0]);
      n_fp[build_way]       = fp_of(build_way[WAY_W-1:0]);
      n_slot[build_way]     = slot_of(build_way[WAY_W-1:0]);
      n_pins[build_way]     = pins_of(build_way[WAY_W-1:0]);
    end
    n_ranks       = way_ranks;
    d_tag_we      = 1'b0;
    d_key_we      = 1'b0;
    d_key_way     = {WAY_W{1'b0}};
    d_key         = owner_key;
    d_own_we      = 1'b0;
    d_own         = target;
    d_own_list    = 1'b0;
    d_own_state   = tgt_state;
    d_own_fp      = tgt_fp;
    d_own_way     = tgt_way;
    d_own_slot    = tgt_slot;
    d_own_status  = tgt_status;
    d_own_new     = tgt_new;
    d_own_vv      = tgt_vv;
    d_own_victim  = tgt_victim;
    d_own_head    = tgt_head;
    d_own_tail    = tgt_tail;
    d_own_count   = tgt_count;
    d_own_due     = 1'b0;
    d_mkey_we     = 1'b0;
    d_vic_we      = 1'b0;
    d_vic         = free_victim;
    d_vic_state   = EL_FCV_FREE;
    d_vic_fp      = l2_fp;
    d_vic_slot    = l2_slot;
    d_vic_key     = l2_key;
    d_vic_lend    = 1'b0;
    d_push        = 1'b0;
    d_push_node   = free_node;
    d_push_create = 1'b0;
    d_link        = 1'b0;
    d_link_node   = list_tail;
    d_pop         = 1'b0;
    d_pop_node    = tgt_head;
    d_cmd         = 1'b0;
    d_cmd_data    = {FCQ_W{1'b0}};
    d_cmd_pool    = 1'b0;
    d_req         = 1'b0;
    d_req_source  = EL_FCG_LOOKUP;
    d_req_create  = l2_op[FCP_CREATE];
    d_req_fp_hi   = fp_of(l2_way);
    d_req_slot    = slot_of(l2_way);
    d_probe       = 1'b0;
    d_probe_hit   = 1'b0;
    d_cnt         = 3'd0;
    d_due_set     = 1'b0;
    d_due_victim  = 1'b0;
    d_del_inc     = 1'b0;
    d_del_dec     = 1'b0;
    install_ok    = 1'b0;
    install_evict = 1'b0;
    install_way   = free_way;
    install_slot  = l2_slot;
    install_new   = l2_status == EL_LKS_NEW;
    l2_handle     = {l2_set, l2_way};

    case (l2_kind)
      // ----------------------------------------------------------------------
      // Packet lookup
      // ----------------------------------------------------------------------
      EL_FCO_LOOKUP: begin
        if (|hit_vector) begin
          d_cnt[0]  = 1'b1;
          l2_handle = {l2_set, hit_way};
          if (way_parked[hit_way] || way_attached[hit_way]) begin
            list_push();
          end else begin
            d_tag_we = 1'b1;
            n_pins[hit_way] = pins_up[hit_way];
            n_ranks = ranks_touched[hit_way];
            d_cmd = 1'b1;
            d_cmd_data = deliver_cmd(l2_handle, EL_LKS_HIT);
          end
        end else if (way_collision || ((|miss_match) && !miss_key_equal) ||
                     ((|victim_fp_match) && !victim_key_equal)) begin
          // fingerprint on chip with another key: refused like a table collision
          d_cnt[1] = 1'b1;
          d_cmd = 1'b1;
          d_cmd_data = deliver_cmd({FLOW_W{1'b0}}, EL_LKS_FULL);
        end else if (|miss_match) begin
          d_cnt[1] = 1'b1;
          list_push();
        end else begin
          d_cnt[1] = 1'b1;
          list_push();
          d_own_list  = 1'b0;
          d_own       = target;
          d_mkey_we   = 1'b1;
          d_own_fp    = l2_fp;
          d_own_way   = {WAY_W{1'b0}};
          d_own_new   = 1'b0;
          d_own_head  = free_node;
          d_own_tail  = free_node;
          d_own_count = {{(COUNT_W - 1) {1'b0}}, 1'b1};
          d_link      = 1'b0;
          if (victim_take) begin
            // take the context back from the victim buffer
            d_own_state = EL_FCM_HELD;
            d_own_slot = victim_slot;
            d_own_status = EL_LKS_HIT;
            d_own_vv = 1'b0;
            d_own_victim = victim_match_index;
            d_own_due = 1'b1;
            d_cmd = 1'b1;
            d_cmd_data = make_cmd(
              EL_FCC_COPY,
              {FLOW_W{1'b0}},
              EL_LKS_HIT,
              1'b0,
              victim_match_index,
              1'b0,
              free_miss,
              {SLOT_W{1'b0}},
              {FP_HI_W{1'b0}}
            );
            d_vic_we = 1'b1;
            d_vic = victim_match_index;
            d_vic_state = EL_FCV_DRAINED;
            d_vic_lend = 1'b1;
          end else begin
            d_own_state = EL_FCM_WAIT;
            d_own_vv = 1'b0;
            d_req = 1'b1;
            d_req_source = EL_FCG_LOOKUP;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Re-injected record on a pinned handle
      // ----------------------------------------------------------------------
      EL_FCO_REINJECT: begin
        if (way_valid[l2_way]) begin
          d_tag_we = 1'b1;
          n_pins[l2_way] = pins_up[l2_way];
          d_cmd = 1'b1;
          d_cmd_data = deliver_cmd(l2_handle, EL_LKS_HIT);
        end
      end

      // ----------------------------------------------------------------------
      // Timer pseudo-packet from the resident sweep
      // ----------------------------------------------------------------------
      EL_FCO_TIMER: begin
        if (way_valid[l2_way] && !way_deleting[l2_way] && (fp_of(l2_way) == l2_fp_hi)) begin
          if (way_parked[l2_way] || way_attached[l2_way]) begin
            list_push();
          end else begin
            d_tag_we = 1'b1;
            n_pins[l2_way] = pins_up[l2_way];
            d_cmd = 1'b1;
            d_cmd_data = deliver_cmd(l2_handle, EL_LKS_HIT);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Fill from the table and retry of a held fill
      // ----------------------------------------------------------------------
      EL_FCO_FILL, EL_FCO_RETRY: begin
        if (((l2_kind == EL_FCO_FILL) && (tgt_state == EL_FCM_WAIT)) ||
            ((l2_kind == EL_FCO_RETRY) && (tgt_state == EL_FCM_HELD))) begin
          if (l2_kind == EL_FCO_RETRY) begin
            install_slot = tgt_slot;
            install_new  = tgt_new;
          end
          install_ok    = free_way_found || (evict_found && free_victim_found);
          install_evict = !free_way_found;
          install_way   = free_way_found ? free_way : evict_way;
          d_own_we      = 1'b1;
          if (install_ok) begin
            l2_handle = {l2_set, install_way};
            d_tag_we = 1'b1;
            n_valid[install_way] = 1'b1;
            n_parked[install_way] = 1'b0;
            n_closing[install_way] = 1'b0;
            n_deleting[install_way] = 1'b0;
            n_aged[install_way] = 1'b0;
            n_attached[install_way] = tgt_count != {COUNT_W{1'b0}};
            n_owner[install_way] = target;
            n_fp[install_way] = tgt_fp[FP_W-1:SET_W];
            n_slot[install_way] = install_slot;
            n_pins[install_way] = {EL_FC_PINS_W{1'b0}};
            n_ranks = ranks_touched[install_way];
            d_key_we = 1'b1;
            d_key_way = install_way;
            d_own_state = (tgt_count != {COUNT_W{1'b0}}) ? EL_FCM_REPLAY : EL_FCM_FREE;
            d_own_way = install_way;
            d_own_new = install_new;
            d_own_vv = 1'b0;
            d_cmd = 1'b1;
            d_cmd_data = make_cmd(
              EL_FCC_INSTALL,
              l2_handle,
              install_new ? EL_LKS_NEW : EL_LKS_HIT,
              install_evict,
              free_victim,
              tgt_vv,
              tgt_vv ? tgt_victim : target[MISS_W-1:0],
              install_slot,
              {FP_HI_W{1'b0}}
            );
            if (install_evict) begin
              d_cnt[2] = 1'b1;
              d_vic_we = 1'b1;
              d_vic = free_victim;
              d_vic_state = EL_FCV_WRITING;
              d_vic_fp = {fp_of(install_way), l2_set};
              d_vic_slot = slot_of(install_way);
              d_vic_key = key_view[install_way*KEY_W+:KEY_W];
              d_req = 1'b1;
              d_req_source = EL_FCG_WRITE;
            end
          end else begin
            d_own_state = EL_FCM_HELD;
            d_own_slot  = install_slot;
            d_own_new   = install_new;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Lookup refused: the wait list leaves without a flow
      // ----------------------------------------------------------------------
      EL_FCO_REFUSE: begin
        if (tgt_state == EL_FCM_WAIT) begin
          d_own_we = 1'b1;
          d_own_state = EL_FCM_NOFLOW;
          d_own_status = l2_status;
          d_own_slot = {SLOT_W{1'b0}};
          d_own_slot[EL_FCD_CAUSE_LSB+:EL_FCD_CAUSE_W] = l2_answer_error ?
              EL_FTQ_FULL_ERROR[EL_FCD_CAUSE_W-1:0] : EL_FTQ_FULL_REFUSED[EL_FCD_CAUSE_W-1:0];
        end
      end

      // ----------------------------------------------------------------------
      // Replay of the head of a wait list
      // ----------------------------------------------------------------------
      EL_FCO_REPLAY: begin
        if (((tgt_state == EL_FCM_REPLAY) || (tgt_state == EL_FCM_NOFLOW)) &&
            (tgt_count != {COUNT_W{1'b0}})) begin
          d_pop       = 1'b1;
          d_pop_node  = tgt_head;
          d_own_we    = 1'b1;
          d_own_head  = tgt_next;
          d_own_count = tgt_count - 1'b1;
          d_own_new   = 1'b0;
          d_cmd       = 1'b1;
          d_cmd_pool  = 1'b1;
          if (tgt_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) d_own_state = EL_FCM_FREE;
          if (tgt_state == EL_FCM_REPLAY) begin
            l2_handle       = {l2_set, tgt_way};
            d_tag_we        = 1'b1;
            n_pins[tgt_way] = pins_up[tgt_way];
            if (tgt_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) n_attached[tgt_way] = 1'b0;
            d_cmd_data = deliver_cmd(l2_handle, tgt_new ? EL_LKS_NEW : EL_LKS_HIT);
          end else begin
            d_cmd_data = deliver_cmd(refused_flow, tgt_status);
            // Only the record whose lookup was refused or failed takes the
            // outcome; the next record repeats the lookup with its own create
            // flag.
            if (tgt_count != {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
              d_own_state = EL_FCM_WAIT;
              d_req = 1'b1;
              d_req_source = EL_FCG_REPEAT;
              d_req_create = tgt_next_create;
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Pin, unpin, park, unpark, close and reopen
      // ----------------------------------------------------------------------
      EL_FCO_PORT: begin
        if (way_valid[l2_way]) begin
          d_tag_we = 1'b1;
          case (l2_portop)
            EL_FCOP_PIN:   n_pins[l2_way] = pins_up[l2_way];
            EL_FCOP_UNPIN: begin
              if (pins_of(l2_way) != {EL_FC_PINS_W{1'b0}}) n_pins[l2_way] = pins_of(l2_way) - 1'b1;
            end
            EL_FCOP_PARK: begin
              n_parked[l2_way] = 1'b1;
              d_own_we         = 1'b1;
              d_own_state      = EL_FCM_PARKED;
              if (!way_attached[l2_way]) begin
                n_attached[l2_way] = 1'b1;
                n_owner[l2_way]    = free_park;
                d_own_fp           = {fp_of(l2_way), l2_set};
                d_own_way          = l2_way;
                d_own_new          = 1'b0;
                d_own_vv           = 1'b0;
                d_own_count        = {COUNT_W{1'b0}};
              end
            end
            EL_FCOP_UNPARK: begin
              n_parked[l2_way] = 1'b0;
              if (way_attached[l2_way]) begin
                d_own_we = 1'b1;
                if (tgt_count != {COUNT_W{1'b0}}) begin
                  d_own_state = EL_FCM_REPLAY;
                  d_own_way   = l2_way;
                end else begin
                  d_own_state        = EL_FCM_FREE;
                  n_attached[l2_way] = 1'b0;
                end
              end
            end
            EL_FCOP_CLOSE: n_closing[l2_way] = 1'b1;
            EL_FCOP_AGE: begin
              n_closing[l2_way] = 1'b1;
              n_aged[l2_way]    = 1'b1;
            end
            EL_FCOP_REOPEN: begin
              n_closing[l2_way] = 1'b0;
              n_aged[l2_way]    = 1'b0;
            end
            default:       ;
          endcase
          d_due_set = (n_pins[l2_way] == {EL_FC_PINS_W{1'b0}}) || (l2_portop == EL_FCOP_UNPARK);
        end
      end

      // ----------------------------------------------------------------------
      // Table acknowledges
      // ----------------------------------------------------------------------
      EL_FCO_WRITE_ACK: begin
        d_vic_we     = 1'b1;
        d_vic        = l2_victim;
        d_vic_state  = EL_FCV_FREE;
        d_due_victim = 1'b1;
      end

      EL_FCO_DELETE_ACK: begin
        d_tag_we           = 1'b1;
        n_valid[l2_way]    = 1'b0;
        n_parked[l2_way]   = 1'b0;
        n_closing[l2_way]  = 1'b0;
        n_deleting[l2_way] = 1'b0;
        n_aged[l2_way]     = 1'b0;
        n_attached[l2_way] = 1'b0;
        n_pins[l2_way]     = {EL_FC_PINS_W{1'b0}};
        d_del_dec          = 1'b1;
        d_due_set          = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Probe from the table
      // ----------------------------------------------------------------------
      EL_FCO_PROBE: begin
        d_probe = 1'b1;
        d_probe_hit = owner_fp_hit || victim_probe_hit || (|way_slot_hit);
      end

      // ----------------------------------------------------------------------
      // Resident sweep step
      // ----------------------------------------------------------------------
      EL_FCO_SWEEP: begin
        if (way_valid[l2_way] && !way_deleting[l2_way] && !way_closing[l2_way]) begin
          d_cmd = 1'b1;
          d_cmd_data = make_cmd(
            EL_FCC_SWEEP,
            l2_handle,
            EL_LKS_HIT,
            1'b0,
            {VICTIM_W{1'b0}},
            1'b0,
            {MISS_W{1'b0}},
            {SLOT_W{1'b0}},
            fp_of(
              l2_way)
          );
        end
      end

      default: ;
    endcase

    // A closing way without pins or waiting packets is deleted
    delete_ok = ((l2_kind == EL_FCO_PORT) || (l2_kind == EL_FCO_SWEEP)) && n_valid[l2_way] &&
        n_closing[l2_way] && !n_deleting[l2_way] && !n_attached[l2_way] && !n_parked[l2_way] &&
        (n_pins[l2_way] == {EL_FC_PINS_W{1'b0}}) && (delete_view < DELETES[DELETE_W-1:0]);
    if (delete_ok) begin
      d_tag_we = 1'b1;
      n_deleting[l2_way] = 1'b1;
      d_del_inc = 1'b1;
      d_req = 1'b1;
      d_req_source = EL_FCG_DELETE;
      d_req_create = n_aged[l2_way];
    end

    // set word
    for (build_way = 0; build_way < WAYS; build_way = build_way + 1) begin
      d_tag[build_way*FCT_W+:FCT_W] = {
        n_aged[build_way],
        n_pins[build_way],
        n_slot[build_way],
        n_fp[build_way],
        n_owner[build_way],
        n_attached[build_way],
        n_deleting[build_way],
        n_closing[build_way],
        n_parked[build_way],
        n_valid[build_way]
      };
    end
    d_tag[RANK_LSB+:2*WAYS] = n_ranks;
    if (!l2_valid) begin
      d_tag_we     = 1'b0;
      d_key_we     = 1'b0;
      d_own_we     = 1'b0;
      d_mkey_we    = 1'b0;
      d_vic_we     = 1'b0;
      d_push       = 1'b0;
      d_link       = 1'b0;
      d_pop        = 1'b0;
      d_cmd        = 1'b0;
      d_req        = 1'b0;
      d_probe      = 1'b0;
      d_cnt        = 3'd0;
      d_due_set    = 1'b0;
      d_due_victim = 1'b0;
      d_del_inc    = 1'b0;
      d_del_dec    = 1'b0;
    end
  end

endmodule
