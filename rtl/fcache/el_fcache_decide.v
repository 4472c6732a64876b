// ============================================================================
// el_fcache_decide.v : lookup pipeline decision stage
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_decide (
    input wire clk,

    // operation in L2
    input wire                l2_valid,
    input wire [EL_FCP_W-1:0] l2_op,

    // way fields and keys of the set
    input wire [             EL_FC_WAYS-1:0] way_valid,
    input wire [             EL_FC_WAYS-1:0] way_parked,
    input wire [             EL_FC_WAYS-1:0] way_closing,
    input wire [             EL_FC_WAYS-1:0] way_deleting,
    input wire [             EL_FC_WAYS-1:0] way_attached,
    input wire [             EL_FC_WAYS-1:0] way_aged,
    input wire [EL_FC_WAYS*EL_FC_OWNER_W-1:0] way_owner,
    input wire [EL_FC_WAYS*EL_FC_FP_HI_W-1:0] way_fp,
    input wire [    EL_FC_WAYS*EL_SLOT_W-1:0] way_slot,
    input wire [ EL_FC_WAYS*EL_FC_PINS_W-1:0] way_pins,
    input wire [           2*EL_FC_WAYS-1:0] way_ranks,
    input wire [     EL_FC_WAYS*EL_KEY_W-1:0] key_view,

    // miss-entry and victim keys
    input wire                    miss_key_equal,
    input wire                    victim_key_equal,
    input wire [   EL_SLOT_W-1:0] victim_slot,
    input wire [EL_FC_MKEY_W-1:0] owner_mkey,

    // owner, victim and node views
    input wire [      EL_FC_OWNERS*EL_FCM_W-1:0] view_state,
    input wire [       EL_FC_OWNERS*EL_FP_W-1:0] view_fp,
    input wire [   EL_FC_OWNERS*EL_FC_WAY_W-1:0] view_way,
    input wire [     EL_FC_OWNERS*EL_SLOT_W-1:0] view_slot,
    input wire [      EL_FC_OWNERS*EL_LKS_W-1:0] view_status,
    input wire [               EL_FC_OWNERS-1:0] view_new,
    input wire [               EL_FC_OWNERS-1:0] view_vv,
    input wire [EL_FC_OWNERS*EL_FC_VICTIM_W-1:0] view_victim,
    input wire [  EL_FC_OWNERS*EL_FC_NODE_W-1:0] view_head,
    input wire [  EL_FC_OWNERS*EL_FC_NODE_W-1:0] view_tail,
    input wire [ EL_FC_OWNERS*EL_FC_COUNT_W-1:0] view_count,
    input wire [   EL_FC_NODES*EL_FC_NODE_W-1:0] next_view,
    input wire [                EL_FC_NODES-1:0] node_create_view,
    input wire [             EL_FC_DELETE_W-1:0] delete_view,

    // search results
    input wire [    EL_FC_WAYS-1:0] hit_vector,
    input wire                      way_collision,
    input wire [   EL_FC_WAY_W-1:0] hit_way,
    input wire [   EL_FC_WAY_W-1:0] free_way,
    input wire                      free_way_found,
    input wire [   EL_FC_WAY_W-1:0] evict_way,
    input wire                      evict_found,
    input wire [  EL_FC_MISSES-1:0] miss_match,
    input wire [  EL_FC_MISS_W-1:0] miss_match_index,
    input wire [  EL_FC_MISS_W-1:0] free_miss,
    input wire [ EL_FC_OWNER_W-1:0] free_park,
    input wire                      owner_fp_hit,
    input wire [ EL_FC_VICTIMS-1:0] victim_fp_match,
    input wire [EL_FC_VICTIM_W-1:0] victim_match_index,
    input wire [EL_FC_VICTIM_W-1:0] free_victim,
    input wire                      free_victim_found,
    input wire                      victim_probe_hit,
    input wire [  EL_FC_NODE_W-1:0] free_node,

    // decided writes, registered for L3
    output reg                      w_tag_we,
    output reg [   EL_FC_SET_W-1:0] w_tag,
    output reg                      w_key_we,
    output reg [   EL_FC_WAY_W-1:0] w_key_way,
    output reg [      EL_KEY_W-1:0] w_key,
    output reg                      w_own_we,
    output reg [ EL_FC_OWNER_W-1:0] w_own,
    output reg [      EL_FCM_W-1:0] w_own_state,
    output reg [       EL_FP_W-1:0] w_own_fp,
    output reg [   EL_FC_WAY_W-1:0] w_own_way,
    output reg [     EL_SLOT_W-1:0] w_own_slot,
    output reg [      EL_LKS_W-1:0] w_own_status,
    output reg                      w_own_new,
    output reg                      w_own_vv,
    output reg [EL_FC_VICTIM_W-1:0] w_own_victim,
    output reg [  EL_FC_NODE_W-1:0] w_own_head,
    output reg [  EL_FC_NODE_W-1:0] w_own_tail,
    output reg [ EL_FC_COUNT_W-1:0] w_own_count,
    output reg                      w_own_due,
    output reg                      w_own_list,
    output reg                      w_mkey_we,
    output reg                      w_vic_we,
    output reg [EL_FC_VICTIM_W-1:0] w_vic,
    output reg [               1:0] w_vic_state,
    output reg [       EL_FP_W-1:0] w_vic_fp,
    output reg [     EL_SLOT_W-1:0] w_vic_slot,
    output reg [      EL_KEY_W-1:0] w_vic_key,
    output reg                      w_vic_lend,
    output reg                      w_push,
    output reg [  EL_FC_NODE_W-1:0] w_push_node,
    output reg                      w_push_create,
    output reg                      w_link,
    output reg [  EL_FC_NODE_W-1:0] w_link_node,
    output reg                      w_pop,
    output reg [  EL_FC_NODE_W-1:0] w_pop_node,
    output reg                      w_cmd,
    output reg [      EL_FCQ_W-1:0] w_cmd_data,
    output reg                      w_cmd_pool,
    output reg                      w_req,
    output reg [    EL_FCG_W-1:0] w_req_source,
    output reg                      w_req_create,
    output reg [ EL_FC_FP_HI_W-1:0] w_req_fp_hi,
    output reg [     EL_SLOT_W-1:0] w_req_slot,
    output reg                      w_probe,
    output reg                      w_probe_hit,
    output reg [               2:0] w_cnt,
    output reg                      w_due_set,
    output reg                      w_due_victim,
    output reg                      w_del_inc,
    output reg                      w_del_dec,
    output reg [ 2*EL_BUCKET_W-1:0] w_req_buckets
);

  // ==========================================================================
  // Operation fields
  // ==========================================================================
  wire [EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_CACHE_SET_W-1:0] l2_set = l2_op[EL_FCP_SET_LSB+:EL_CACHE_SET_W];
  wire [EL_FC_WAY_W-1:0] l2_way = l2_op[EL_FCP_WAY_LSB+:EL_FC_WAY_W];
  wire [EL_FC_OWNER_W-1:0] l2_owner = l2_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W];
  wire [EL_FCOP_W-1:0] l2_portop = l2_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W];
  wire [EL_LKS_W-1:0] l2_status = l2_op[EL_FCP_STATUS_LSB+:EL_LKS_W];
  wire [EL_SLOT_W-1:0] l2_slot = l2_op[EL_FCP_SLOT_LSB+:EL_SLOT_W];
  wire [EL_FC_VICTIM_W-1:0] l2_victim = l2_op[EL_FCP_VICTIM_LSB+:EL_FC_VICTIM_W];
  wire [EL_KEY_W-1:0] l2_key = l2_op[EL_FCP_KEY_LSB+:EL_KEY_W];
  wire [EL_FP_W-1:0] l2_fp = l2_op[EL_FCP_FP_LSB+:EL_FP_W];
  wire [EL_FC_FP_HI_W-1:0] l2_fp_hi = l2_fp[EL_FP_W-1:EL_CACHE_SET_W];
  // the record itself joins the command or the wait list in L3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_FCP_W-1:0] unused_op = l2_op;
  /* verilator lint_on UNUSEDSIGNAL */

  // fields of one way
  function automatic [EL_FC_OWNER_W-1:0] owner_of(input [EL_FC_WAY_W-1:0] way);
    owner_of = way_owner[way*EL_FC_OWNER_W+:EL_FC_OWNER_W];
  endfunction

  function automatic [EL_FC_FP_HI_W-1:0] fp_of(input [EL_FC_WAY_W-1:0] way);
    fp_of = way_fp[way*EL_FC_FP_HI_W+:EL_FC_FP_HI_W];
  endfunction

  function automatic [EL_SLOT_W-1:0] slot_of(input [EL_FC_WAY_W-1:0] way);
    slot_of = way_slot[way*EL_SLOT_W+:EL_SLOT_W];
  endfunction

  function automatic [EL_FC_PINS_W-1:0] pins_of(input [EL_FC_WAY_W-1:0] way);
    pins_of = way_pins[way*EL_FC_PINS_W+:EL_FC_PINS_W];
  endfunction

  function automatic [2*EL_FC_WAYS-1:0] rank_touch(input [2*EL_FC_WAYS-1:0] ranks,
                                                   input [EL_FC_WAY_W-1:0] way);
    integer rank_index;
    reg [1:0] rank_old;
    begin
      rank_old = ranks[way*2+:2];
      for (rank_index = 0; rank_index < EL_FC_WAYS; rank_index = rank_index + 1) begin
        if (rank_index == {30'd0, way}) rank_touch[rank_index*2+:2] = 2'd0;
        else if (ranks[rank_index*2+:2] < rank_old)
          rank_touch[rank_index*2+:2] = ranks[rank_index*2+:2] + 2'd1;
        else rank_touch[rank_index*2+:2] = ranks[rank_index*2+:2];
      end
    end
  endfunction

  wire victim_take = (|victim_fp_match) && victim_key_equal;

  // ==========================================================================
  // Records
  // ==========================================================================
  // The packet field is filled in L3 from the operation or the wait list.
  function automatic [EL_FCQ_W-1:0] make_cmd(
      input [EL_FCC_W-1:0] kind, input [EL_FLOW_W-1:0] flow, input [EL_LKS_W-1:0] status,
      input evict, input [EL_FC_VICTIM_W-1:0] victim, input from_victim,
      input [EL_FC_MISS_W-1:0] source, input [EL_SLOT_W-1:0] slot, input [EL_FC_FP_HI_W-1:0] fp_hi);
    begin
      make_cmd = {EL_FCQ_W{1'b0}};
      make_cmd[EL_FCQ_KIND_LSB+:EL_FCC_W] = kind;
      make_cmd[EL_FCQ_FLOW_LSB+:EL_FLOW_W] = flow;
      make_cmd[EL_FCQ_STATUS_LSB+:EL_LKS_W] = status;
      make_cmd[EL_FCQ_EVICT] = evict;
      make_cmd[EL_FCQ_VICTIM_LSB+:EL_FC_VICTIM_W] = victim;
      make_cmd[EL_FCQ_FROM_VICT] = from_victim;
      make_cmd[EL_FCQ_SRC_LSB+:EL_FC_MISS_W] = source;
      make_cmd[EL_FCQ_SLOT_LSB+:EL_SLOT_W] = slot;
      make_cmd[EL_FCQ_FP_LSB+:EL_FC_FP_HI_W] = fp_hi;
    end
  endfunction

  function automatic [EL_FCQ_W-1:0] deliver_cmd(input [EL_FLOW_W-1:0] flow,
                                                input [EL_LKS_W-1:0] status);
    deliver_cmd = make_cmd(EL_FCC_DELIVER, flow, status, 1'b0, {EL_FC_VICTIM_W{1'b0}}, 1'b0,
                           {EL_FC_MISS_W{1'b0}}, {EL_SLOT_W{1'b0}}, {EL_FC_FP_HI_W{1'b0}});
  endfunction

  // ==========================================================================
  // Decided writes
  // ==========================================================================
  reg                      d_tag_we;
  reg [   EL_FC_SET_W-1:0] d_tag;
  reg                      d_key_we;
  reg [   EL_FC_WAY_W-1:0] d_key_way;
  reg [      EL_KEY_W-1:0] d_key;
  reg                      d_own_we;
  reg [ EL_FC_OWNER_W-1:0] d_own;
  reg [      EL_FCM_W-1:0] d_own_state;
  reg [       EL_FP_W-1:0] d_own_fp;
  reg [   EL_FC_WAY_W-1:0] d_own_way;
  reg [     EL_SLOT_W-1:0] d_own_slot;
  reg [      EL_LKS_W-1:0] d_own_status;
  reg                      d_own_new;
  reg                      d_own_vv;
  reg [EL_FC_VICTIM_W-1:0] d_own_victim;
  reg [  EL_FC_NODE_W-1:0] d_own_head;
  reg [  EL_FC_NODE_W-1:0] d_own_tail;
  reg [ EL_FC_COUNT_W-1:0] d_own_count;
  reg                      d_own_due;
  reg                      d_own_list;
  reg                      d_mkey_we;
  reg                      d_vic_we;
  reg [EL_FC_VICTIM_W-1:0] d_vic;
  reg [               1:0] d_vic_state;
  reg [       EL_FP_W-1:0] d_vic_fp;
  reg [     EL_SLOT_W-1:0] d_vic_slot;
  reg [      EL_KEY_W-1:0] d_vic_key;
  reg                      d_vic_lend;
  reg                      d_push;
  reg [  EL_FC_NODE_W-1:0] d_push_node;
  reg                      d_push_create;
  reg                      d_link;
  reg [  EL_FC_NODE_W-1:0] d_link_node;
  reg                      d_pop;
  reg [  EL_FC_NODE_W-1:0] d_pop_node;
  reg                      d_cmd;
  reg [      EL_FCQ_W-1:0] d_cmd_data;
  reg                      d_cmd_pool;
  reg                      d_req;
  reg [    EL_FCG_W-1:0] d_req_source;
  reg                      d_req_create;
  reg [ EL_FC_FP_HI_W-1:0] d_req_fp_hi;
  reg [     EL_SLOT_W-1:0] d_req_slot;
  reg                      d_probe;
  reg                      d_probe_hit;
  reg [               2:0] d_cnt;
  reg                      d_due_set;
  reg                      d_due_victim;
  reg                      d_del_inc;
  reg                      d_del_dec;

  // ==========================================================================
  // Target owner of the operation
  // ==========================================================================
  // The owner a lookup joins is known only after the key compares, so it
  // selects just the list fields; every other field comes from the owner
  // the operation names, which is known early.
  reg  [ EL_FC_OWNER_W-1:0] target;
  reg  [ EL_FC_OWNER_W-1:0] list_target;
  wire [  EL_FC_NODE_W-1:0] list_head = view_head[list_target*EL_FC_NODE_W+:EL_FC_NODE_W];
  wire [  EL_FC_NODE_W-1:0] list_tail = view_tail[list_target*EL_FC_NODE_W+:EL_FC_NODE_W];
  wire [ EL_FC_COUNT_W-1:0] list_count = view_count[list_target*EL_FC_COUNT_W+:EL_FC_COUNT_W];
  wire [      EL_FCM_W-1:0] list_state = view_state[list_target*EL_FCM_W+:EL_FCM_W];
  wire [      EL_FCM_W-1:0] tgt_state = view_state[target*EL_FCM_W+:EL_FCM_W];
  wire [       EL_FP_W-1:0] tgt_fp = view_fp[target*EL_FP_W+:EL_FP_W];
  wire [   EL_FC_WAY_W-1:0] tgt_way = view_way[target*EL_FC_WAY_W+:EL_FC_WAY_W];
  wire [     EL_SLOT_W-1:0] tgt_slot = view_slot[target*EL_SLOT_W+:EL_SLOT_W];
  wire [      EL_LKS_W-1:0] tgt_status = view_status[target*EL_LKS_W+:EL_LKS_W];
  wire                      tgt_new = view_new[target];
  wire                      tgt_vv = view_vv[target];
  wire [EL_FC_VICTIM_W-1:0] tgt_victim = view_victim[target*EL_FC_VICTIM_W+:EL_FC_VICTIM_W];
  wire [  EL_FC_NODE_W-1:0] tgt_head = view_head[target*EL_FC_NODE_W+:EL_FC_NODE_W];
  wire [  EL_FC_NODE_W-1:0] tgt_tail = view_tail[target*EL_FC_NODE_W+:EL_FC_NODE_W];
  wire [ EL_FC_COUNT_W-1:0] tgt_count = view_count[target*EL_FC_COUNT_W+:EL_FC_COUNT_W];
  wire [  EL_FC_NODE_W-1:0] tgt_next = next_view[tgt_head*EL_FC_NODE_W+:EL_FC_NODE_W];
  wire                      tgt_next_create = node_create_view[tgt_next];

  always @* begin
    case (l2_kind)
      EL_FCO_LOOKUP: target = {1'b0, free_miss};
      EL_FCO_TIMER: target = owner_of(l2_way);
      EL_FCO_PORT: begin
        if ((l2_portop == EL_FCOP_PARK) && !way_attached[l2_way]) target = free_park;
        else target = owner_of(l2_way);
      end
      default: target = l2_owner;
    endcase
    list_target = target;
    if (l2_kind == EL_FCO_LOOKUP) begin
      if (|hit_vector) list_target = owner_of(hit_way);
      else if (|miss_match) list_target = {1'b0, miss_match_index};
    end
  end

  // pin counts and recency ranks for each way that the operation may touch
  reg [EL_FC_PINS_W-1:0] pins_up[0:EL_FC_WAYS-1];
  reg [2*EL_FC_WAYS-1:0] ranks_touched[0:EL_FC_WAYS-1];
  integer touch_way;
  always @* begin
    for (touch_way = 0; touch_way < EL_FC_WAYS; touch_way = touch_way + 1) begin
      pins_up[touch_way] = pins_of(touch_way[EL_FC_WAY_W-1:0]) + 1'b1;
      ranks_touched[touch_way] = rank_touch(way_ranks, touch_way[EL_FC_WAY_W-1:0]);
    end
  end

  // ==========================================================================
  // L2 decision
  // ==========================================================================
  reg [EL_FC_WAYS-1:0] n_valid;
  reg [EL_FC_WAYS-1:0] n_parked;
  reg [EL_FC_WAYS-1:0] n_closing;
  reg [EL_FC_WAYS-1:0] n_deleting;
  reg [EL_FC_WAYS-1:0] n_attached;
  reg [EL_FC_WAYS-1:0] n_aged;
  reg [EL_FC_OWNER_W-1:0] n_owner[0:EL_FC_WAYS-1];
  reg [EL_FC_FP_HI_W-1:0] n_fp[0:EL_FC_WAYS-1];
  reg [EL_SLOT_W-1:0] n_slot[0:EL_FC_WAYS-1];
  reg [EL_FC_PINS_W-1:0] n_pins[0:EL_FC_WAYS-1];
  reg [2*EL_FC_WAYS-1:0] n_ranks;

  reg [EL_FLOW_W-1:0] l2_handle;
  reg [EL_FC_WAY_W-1:0] install_way;
  reg install_evict;
  reg install_ok;
  reg [EL_SLOT_W-1:0] install_slot;
  reg install_new;
  reg delete_ok;
  integer build_way;

  // push the operation's record onto the list of the owner it joins
  task automatic list_push;
    begin
      d_push        = 1'b1;
      d_push_node   = free_node;
      d_push_create = l2_op[EL_FCP_CREATE];
      d_link        = list_count != {EL_FC_COUNT_W{1'b0}};
      d_link_node   = list_tail;
      d_own_we      = 1'b1;
      d_own_list    = 1'b1;
      d_own         = list_target;
      d_own_state   = list_state;
      d_own_head    = (list_count == {EL_FC_COUNT_W{1'b0}}) ? free_node : list_head;
      d_own_tail    = free_node;
      d_own_count   = list_count + 1'b1;
    end
  endtask

  always @* begin
    // defaults: nothing written
    for (build_way = 0; build_way < EL_FC_WAYS; build_way = build_way + 1) begin
      n_valid[build_way]    = way_valid[build_way];
      n_parked[build_way]   = way_parked[build_way];
      n_closing[build_way]  = way_closing[build_way];
      n_deleting[build_way] = way_deleting[build_way];
      n_attached[build_way] = way_attached[build_way];
      n_aged[build_way]     = way_aged[build_way];
      n_owner[build_way]    = owner_of(build_way[EL_FC_WAY_W-1:0]);
      n_fp[build_way]       = fp_of(build_way[EL_FC_WAY_W-1:0]);
      n_slot[build_way]     = slot_of(build_way[EL_FC_WAY_W-1:0]);
      n_pins[build_way]     = pins_of(build_way[EL_FC_WAY_W-1:0]);
    end
    n_ranks       = way_ranks;
    d_tag_we      = 1'b0;
    d_key_we      = 1'b0;
    d_key_way     = {EL_FC_WAY_W{1'b0}};
    d_key         = owner_mkey[EL_KEY_W-1:0];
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
    d_cmd_data    = {EL_FCQ_W{1'b0}};
    d_cmd_pool    = 1'b0;
    d_req         = 1'b0;
    d_req_source  = EL_FCG_LOOKUP;
    d_req_create  = l2_op[EL_FCP_CREATE];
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
          d_cmd_data = deliver_cmd({EL_FLOW_W{1'b0}}, EL_LKS_FULL);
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
          d_own_way   = {EL_FC_WAY_W{1'b0}};
          d_own_new   = 1'b0;
          d_own_head  = free_node;
          d_own_tail  = free_node;
          d_own_count = {{(EL_FC_COUNT_W - 1) {1'b0}}, 1'b1};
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
              {EL_FLOW_W{1'b0}},
              EL_LKS_HIT,
              1'b0,
              victim_match_index,
              1'b0,
              free_miss,
              {EL_SLOT_W{1'b0}},
              {EL_FC_FP_HI_W{1'b0}}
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
            n_attached[install_way] = tgt_count != {EL_FC_COUNT_W{1'b0}};
            n_owner[install_way] = target;
            n_fp[install_way] = tgt_fp[EL_FP_W-1:EL_CACHE_SET_W];
            n_slot[install_way] = install_slot;
            n_pins[install_way] = {EL_FC_PINS_W{1'b0}};
            n_ranks = ranks_touched[install_way];
            d_key_we = 1'b1;
            d_key_way = install_way;
            d_own_state = (tgt_count != {EL_FC_COUNT_W{1'b0}}) ? EL_FCM_REPLAY : EL_FCM_FREE;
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
              tgt_vv ? tgt_victim : target[EL_FC_MISS_W-1:0],
              install_slot,
              {EL_FC_FP_HI_W{1'b0}}
            );
            if (install_evict) begin
              d_cnt[2] = 1'b1;
              d_vic_we = 1'b1;
              d_vic = free_victim;
              d_vic_state = EL_FCV_WRITING;
              d_vic_fp = {fp_of(install_way), l2_set};
              d_vic_slot = slot_of(install_way);
              d_vic_key = key_view[install_way*EL_KEY_W+:EL_KEY_W];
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
          d_own_we     = 1'b1;
          d_own_state  = EL_FCM_NOFLOW;
          d_own_status = l2_status;
        end
      end

      // ----------------------------------------------------------------------
      // Replay of the head of a wait list
      // ----------------------------------------------------------------------
      EL_FCO_REPLAY: begin
        if (((tgt_state == EL_FCM_REPLAY) || (tgt_state == EL_FCM_NOFLOW)) &&
            (tgt_count != {EL_FC_COUNT_W{1'b0}})) begin
          d_pop       = 1'b1;
          d_pop_node  = tgt_head;
          d_own_we    = 1'b1;
          d_own_head  = tgt_next;
          d_own_count = tgt_count - 1'b1;
          d_own_new   = 1'b0;
          d_cmd       = 1'b1;
          d_cmd_pool  = 1'b1;
          if (tgt_count == {{(EL_FC_COUNT_W - 1) {1'b0}}, 1'b1}) d_own_state = EL_FCM_FREE;
          if (tgt_state == EL_FCM_REPLAY) begin
            l2_handle       = {l2_set, tgt_way};
            d_tag_we        = 1'b1;
            n_pins[tgt_way] = pins_up[tgt_way];
            if (tgt_count == {{(EL_FC_COUNT_W - 1) {1'b0}}, 1'b1}) n_attached[tgt_way] = 1'b0;
            d_cmd_data = deliver_cmd(l2_handle, tgt_new ? EL_LKS_NEW : EL_LKS_HIT);
          end else begin
            d_cmd_data = deliver_cmd({EL_FLOW_W{1'b0}}, tgt_status);
            // Only the record whose lookup was refused takes the refusal; the
            // next record repeats the lookup with its own create flag.
            if (tgt_count != {{(EL_FC_COUNT_W - 1) {1'b0}}, 1'b1}) begin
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
            EL_FCOP_PIN:    n_pins[l2_way] = pins_up[l2_way];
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
                d_own_count        = {EL_FC_COUNT_W{1'b0}};
              end
            end
            EL_FCOP_UNPARK: begin
              n_parked[l2_way] = 1'b0;
              if (way_attached[l2_way]) begin
                d_own_we = 1'b1;
                if (tgt_count != {EL_FC_COUNT_W{1'b0}}) begin
                  d_own_state = EL_FCM_REPLAY;
                  d_own_way   = l2_way;
                end else begin
                  d_own_state        = EL_FCM_FREE;
                  n_attached[l2_way] = 1'b0;
                end
              end
            end
            EL_FCOP_CLOSE:  n_closing[l2_way] = 1'b1;
            EL_FCOP_AGE: begin
              n_closing[l2_way] = 1'b1;
              n_aged[l2_way]    = 1'b1;
            end
            EL_FCOP_REOPEN: begin
              n_closing[l2_way] = 1'b0;
              n_aged[l2_way]    = 1'b0;
            end
            default:        ;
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
        d_probe_hit = owner_fp_hit || victim_probe_hit ||
            (way_valid[0] && (slot_of(0) == l2_slot)) || (way_valid[1] && (slot_of(1) == l2_slot)) ||
            (way_valid[2] && (slot_of(2) == l2_slot)) || (way_valid[3] && (slot_of(3) == l2_slot));
      end

      // ----------------------------------------------------------------------
      // Resident sweep step
      // ----------------------------------------------------------------------
      EL_FCO_SWEEP: begin
        if (way_valid[l2_way] && !way_deleting[l2_way] && !way_closing[l2_way]) begin
          d_cmd = 1'b1;
          d_cmd_data = make_cmd(EL_FCC_SWEEP, l2_handle, EL_LKS_HIT, 1'b0,
                                {EL_FC_VICTIM_W{1'b0}}, 1'b0, {EL_FC_MISS_W{1'b0}}, {EL_SLOT_W{1'b0}},
                                fp_of(l2_way));
        end
      end

      default: ;
    endcase

    // A closing way without pins or waiting packets is deleted
    delete_ok = ((l2_kind == EL_FCO_PORT) || (l2_kind == EL_FCO_SWEEP)) && n_valid[l2_way] &&
        n_closing[l2_way] && !n_deleting[l2_way] && !n_attached[l2_way] && !n_parked[l2_way] &&
        (n_pins[l2_way] == {EL_FC_PINS_W{1'b0}}) && (delete_view < EL_FC_DELETES[EL_FC_DELETE_W-1:0]);
    if (delete_ok) begin
      d_tag_we = 1'b1;
      n_deleting[l2_way] = 1'b1;
      d_del_inc = 1'b1;
      d_req = 1'b1;
      d_req_source = EL_FCG_DELETE;
      d_req_create = n_aged[l2_way];
    end

    // set word
    for (build_way = 0; build_way < EL_FC_WAYS; build_way = build_way + 1) begin
      d_tag[build_way*EL_FCT_W+:EL_FCT_W] = {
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
    d_tag[EL_FC_RANK_LSB+:2*EL_FC_WAYS] = n_ranks;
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
    w_req_buckets <= owner_mkey[EL_KEY_W+:2*EL_BUCKET_W];
    w_probe <= d_probe;
    w_probe_hit <= d_probe_hit;
    w_cnt <= d_cnt;
    w_due_set <= d_due_set;
    w_due_victim <= d_due_victim;
    w_del_inc <= d_del_inc;
    w_del_dec <= d_del_dec;
  end

endmodule
