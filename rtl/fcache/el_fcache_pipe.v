// ============================================================================
// el_fcache_pipe.v : lookup pipeline over tags, keys and miss entries
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_pipe (
    input wire clk,
    input wire rst_n,

    // issued operation (L1)
    input wire                l1_valid,
    input wire [EL_FCP_W-1:0] l1_op,

    // issue support
    output wire                      init_busy,
    output wire                      lookup_room,
    output wire                      node_room,
    output wire                      park_room,
    input  wire [  EL_FTQ_TAG_W-1:0] rsp_tag,
    input  wire [ EL_FTQ_KIND_W-1:0] rsp_kind,
    output wire [EL_CACHE_SET_W-1:0] rsp_set,
    output wire                      replay_valid,
    output wire [ EL_FC_OWNER_W-1:0] replay_owner,
    output wire [EL_CACHE_SET_W-1:0] replay_set,
    output wire                      retry_valid,
    output wire [ EL_FC_OWNER_W-1:0] retry_owner,
    output wire [EL_CACHE_SET_W-1:0] retry_set,

    // context commands
    output reg                cmd_valid,
    output reg [EL_FCQ_W-1:0] cmd_data,

    // table requests
    output reg                req_valid,
    output reg [EL_FCF_W-1:0] req_data,

    // victim buffer events from the context store
    input  wire                      victim_ready_valid,
    input  wire [EL_FC_VICTIM_W-1:0] victim_ready_index,
    input  wire                      victim_lent_clear,
    input  wire [EL_FC_VICTIM_W-1:0] victim_lent_index,
    output wire [ EL_FC_VICTIMS-1:0] victim_data_ready,
    input  wire                      fill_read,
    input  wire [  EL_FC_MISS_W-1:0] fill_read_index,

    // probe answer
    output reg probe_rvalid,
    output reg probe_hit,

    output wire [2:0] ops_in_flight,
    output reg  [2:0] cnt_inc,
    output wire       idle
);

  // ==========================================================================
  // Tag word fields
  // ==========================================================================
  function automatic [EL_FCT_W-1:0] way_of(input [EL_FC_SET_W-1:0] set_word,
                                           input [EL_FC_WAY_W-1:0] way);
    way_of = set_word[way*EL_FCT_W+:EL_FCT_W];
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

  // ==========================================================================
  // Tag invalidation after reset
  // ==========================================================================
  reg [EL_CACHE_SET_W:0] init_count;
  assign init_busy = !init_count[EL_CACHE_SET_W];
  wire [EL_FC_SET_W-1:0] init_word = {8'b11_10_01_00, {(EL_FC_WAYS * EL_FCT_W) {1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {(EL_CACHE_SET_W + 1) {1'b0}};
    end else if (init_busy) begin
      init_count <= init_count + 1'b1;
    end
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  reg                       l2_valid;
  reg  [      EL_FCP_W-1:0] l2_op;
  reg                       l3_valid;
  // L3 uses the set, owner, key and record of the operation only
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      EL_FCP_W-1:0] l3_op;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [      EL_FCO_W-1:0] l1_kind = l1_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_CACHE_SET_W-1:0] l1_set = l1_op[EL_FCP_SET_LSB+:EL_CACHE_SET_W];
  wire [      EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_CACHE_SET_W-1:0] l2_set = l2_op[EL_FCP_SET_LSB+:EL_CACHE_SET_W];
  wire [   EL_FC_WAY_W-1:0] l2_way = l2_op[EL_FCP_WAY_LSB+:EL_FC_WAY_W];
  wire [ EL_FC_OWNER_W-1:0] l2_owner = l2_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W];
  wire [     EL_FCOP_W-1:0] l2_portop = l2_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W];
  wire [      EL_LKS_W-1:0] l2_status = l2_op[EL_FCP_STATUS_LSB+:EL_LKS_W];
  wire [     EL_SLOT_W-1:0] l2_slot = l2_op[EL_FCP_SLOT_LSB+:EL_SLOT_W];
  wire [EL_FC_VICTIM_W-1:0] l2_victim = l2_op[EL_FCP_VICTIM_LSB+:EL_FC_VICTIM_W];
  wire [      EL_PKT_W-1:0] l2_pkt = l2_op[EL_FCP_PKT_LSB+:EL_PKT_W];
  wire [      EL_KEY_W-1:0] l2_key = l2_op[EL_FCP_KEY_LSB+:EL_KEY_W];
  wire [       EL_FP_W-1:0] l2_fp = l2_op[EL_FCP_FP_LSB+:EL_FP_W];
  wire [ EL_FC_FP_HI_W-1:0] l2_fp_hi = l2_fp[EL_FP_W-1:EL_CACHE_SET_W];
  wire [      EL_FCO_W-1:0] l3_kind = l3_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_CACHE_SET_W-1:0] l3_set = l3_op[EL_FCP_SET_LSB+:EL_CACHE_SET_W];
  wire [ EL_FC_OWNER_W-1:0] l3_owner = l3_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W];
  wire [      EL_KEY_W-1:0] l3_key_op = l3_op[EL_FCP_KEY_LSB+:EL_KEY_W];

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
  reg                       w_tag_we;
  reg  [   EL_FC_SET_W-1:0] w_tag;
  reg                       w_key_we;
  reg  [   EL_FC_WAY_W-1:0] w_key_way;
  reg  [      EL_KEY_W-1:0] w_key;
  reg                       w_own_we;
  reg  [ EL_FC_OWNER_W-1:0] w_own;
  reg  [      EL_FCM_W-1:0] w_own_state;
  reg  [       EL_FP_W-1:0] w_own_fp;
  reg  [   EL_FC_WAY_W-1:0] w_own_way;
  reg  [     EL_SLOT_W-1:0] w_own_slot;
  reg  [      EL_LKS_W-1:0] w_own_status;
  reg                       w_own_new;
  reg                       w_own_vv;
  reg  [EL_FC_VICTIM_W-1:0] w_own_victim;
  reg  [  EL_FC_NODE_W-1:0] w_own_head;
  reg  [  EL_FC_NODE_W-1:0] w_own_tail;
  reg  [ EL_FC_COUNT_W-1:0] w_own_count;
  reg                       w_own_due;
  reg                       w_mkey_we;
  reg                       w_vic_we;
  reg  [EL_FC_VICTIM_W-1:0] w_vic;
  reg  [               1:0] w_vic_state;
  reg  [       EL_FP_W-1:0] w_vic_fp;
  reg  [     EL_SLOT_W-1:0] w_vic_slot;
  reg  [      EL_KEY_W-1:0] w_vic_key;
  reg                       w_vic_lend;
  reg                       w_push;
  reg  [  EL_FC_NODE_W-1:0] w_push_node;
  reg                       w_link;
  reg  [  EL_FC_NODE_W-1:0] w_link_node;
  reg                       w_pop;
  reg  [  EL_FC_NODE_W-1:0] w_pop_node;
  reg                       w_cmd;
  reg  [      EL_FCQ_W-1:0] w_cmd_data;
  reg                       w_cmd_pool;
  reg                       w_req;
  reg  [      EL_FCF_W-1:0] w_req_data;
  reg                       w_probe;
  reg                       w_probe_hit;
  reg  [               2:0] w_cnt;
  reg                       w_due_set;
  reg                       w_due_victim;
  reg                       w_del_inc;
  reg                       w_del_dec;

  // L2 decision, registered into the L3 write record
  reg                       d_tag_we;
  reg  [   EL_FC_SET_W-1:0] d_tag;
  reg                       d_key_we;
  reg  [   EL_FC_WAY_W-1:0] d_key_way;
  reg  [      EL_KEY_W-1:0] d_key;
  reg                       d_own_we;
  reg  [ EL_FC_OWNER_W-1:0] d_own;
  reg  [      EL_FCM_W-1:0] d_own_state;
  reg  [       EL_FP_W-1:0] d_own_fp;
  reg  [   EL_FC_WAY_W-1:0] d_own_way;
  reg  [     EL_SLOT_W-1:0] d_own_slot;
  reg  [      EL_LKS_W-1:0] d_own_status;
  reg                       d_own_new;
  reg                       d_own_vv;
  reg  [EL_FC_VICTIM_W-1:0] d_own_victim;
  reg  [  EL_FC_NODE_W-1:0] d_own_head;
  reg  [  EL_FC_NODE_W-1:0] d_own_tail;
  reg  [ EL_FC_COUNT_W-1:0] d_own_count;
  reg                       d_own_due;
  reg                       d_mkey_we;
  reg                       d_vic_we;
  reg  [EL_FC_VICTIM_W-1:0] d_vic;
  reg  [               1:0] d_vic_state;
  reg  [       EL_FP_W-1:0] d_vic_fp;
  reg  [     EL_SLOT_W-1:0] d_vic_slot;
  reg  [      EL_KEY_W-1:0] d_vic_key;
  reg                       d_vic_lend;
  reg                       d_push;
  reg  [  EL_FC_NODE_W-1:0] d_push_node;
  reg                       d_link;
  reg  [  EL_FC_NODE_W-1:0] d_link_node;
  reg                       d_pop;
  reg  [  EL_FC_NODE_W-1:0] d_pop_node;
  reg                       d_cmd;
  reg  [      EL_FCQ_W-1:0] d_cmd_data;
  reg                       d_cmd_pool;
  reg                       d_req;
  reg  [      EL_FCF_W-1:0] d_req_data;
  reg                       d_probe;
  reg                       d_probe_hit;
  reg  [               2:0] d_cnt;
  reg                       d_due_set;
  reg                       d_due_victim;
  reg                       d_del_inc;
  reg                       d_del_dec;

  // ==========================================================================
  // Tag and key RAMs: read in L1, write in L3
  // ==========================================================================
  wire [   EL_FC_SET_W-1:0] tag_rdata;

  el_ram_1r1w #(
      .WIDTH(EL_FC_SET_W),
      .DEPTH(EL_FC_SETS)
  ) u_tag (
      .clk  (clk),
      .re   (l1_valid),
      .raddr(l1_set),
      .rdata(tag_rdata),
      .we   (init_busy || (l3_valid && w_tag_we)),
      .waddr(init_busy ? init_count[EL_CACHE_SET_W-1:0] : l3_set),
      .wdata(init_busy ? init_word : w_tag)
  );

  wire [EL_FC_WAYS*EL_KEY_W-1:0] key_rdata;
  genvar key_index;
  generate
    for (key_index = 0; key_index < EL_FC_WAYS; key_index = key_index + 1) begin : g_key
      el_ram_1r1w #(
          .WIDTH(EL_KEY_W),
          .DEPTH(EL_FC_SETS)
      ) u_key (
          .clk  (clk),
          .re   (l1_valid),
          .raddr(l1_set),
          .rdata(key_rdata[key_index*EL_KEY_W+:EL_KEY_W]),
          .we   (l3_valid && w_key_we && (w_key_way == key_index)),
          .waddr(l3_set),
          .wdata(w_key)
      );
    end
  endgenerate

  // L3 writes made while the operation was in L1
  reg                   fwd_tag_valid;
  reg [EL_FC_SET_W-1:0] fwd_tag;
  reg                   fwd_key_valid;
  reg [EL_FC_WAY_W-1:0] fwd_key_way;
  reg [   EL_KEY_W-1:0] fwd_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_tag_valid <= 1'b0;
      fwd_key_valid <= 1'b0;
    end else begin
      fwd_tag_valid <= l3_valid && w_tag_we && (l3_set == l1_set);
      fwd_key_valid <= l3_valid && w_key_we && (l3_set == l1_set);
    end
  end

  always @(posedge clk) begin
    fwd_tag     <= w_tag;
    fwd_key_way <= w_key_way;
    fwd_key     <= w_key;
  end

  // Forwarded views in L2
  wire l3_tag_same = l3_valid && w_tag_we && (l3_set == l2_set);
  wire [EL_FC_SET_W-1:0] tag_view = l3_tag_same ? w_tag : fwd_tag_valid ? fwd_tag : tag_rdata;

  reg [EL_KEY_W-1:0] key_view[0:EL_FC_WAYS-1];
  integer view_index;
  always @* begin
    for (view_index = 0; view_index < EL_FC_WAYS; view_index = view_index + 1) begin
      if (l3_valid && w_key_we && (l3_set == l2_set) && ({30'd0, w_key_way} == view_index))
        key_view[view_index] = w_key;
      else if (fwd_key_valid && ({30'd0, fwd_key_way} == view_index))
        key_view[view_index] = fwd_key;
      else key_view[view_index] = key_rdata[view_index*EL_KEY_W+:EL_KEY_W];
    end
  end

  // ==========================================================================
  // Owner, victim and node storage with its L2 views
  // ==========================================================================
  wire [EL_FC_OWNERS*EL_FCM_W-1:0] view_state;
  wire [EL_FC_OWNERS*EL_FP_W-1:0] view_fp;
  wire [EL_FC_OWNERS*EL_FC_WAY_W-1:0] view_way;
  wire [EL_FC_OWNERS*EL_SLOT_W-1:0] view_slot;
  wire [EL_FC_OWNERS*EL_LKS_W-1:0] view_status;
  wire [EL_FC_OWNERS-1:0] view_new;
  wire [EL_FC_OWNERS-1:0] view_vv;
  wire [EL_FC_OWNERS*EL_FC_VICTIM_W-1:0] view_victim;
  wire [EL_FC_OWNERS*EL_FC_NODE_W-1:0] view_head;
  wire [EL_FC_OWNERS*EL_FC_NODE_W-1:0] view_tail;
  wire [EL_FC_OWNERS*EL_FC_COUNT_W-1:0] view_count;
  wire [EL_FC_VICTIMS*2-1:0] vview_state;
  wire [EL_FC_VICTIMS*EL_FP_W-1:0] vview_fp;
  wire [EL_FC_VICTIMS*EL_SLOT_W-1:0] vview_slot;
  wire [EL_FC_VICTIMS*EL_KEY_W-1:0] vview_key;
  wire [EL_FC_VICTIMS-1:0] vview_lent;
  wire [EL_FC_NODES-1:0] node_free_view;
  wire [EL_FC_NODES*EL_FC_NODE_W-1:0] next_view;
  wire [EL_FC_DELETE_W-1:0] delete_view;
  wire [EL_FC_MISSES-1:0] miss_lent_view;
  wire [EL_FC_OWNERS-1:0] own_busy;
  wire [EL_FC_OWNERS-1:0] own_held_due;
  wire [EL_FC_OWNERS-1:0] own_replay;
  wire [EL_FC_OWNERS*EL_CACHE_SET_W-1:0] own_set;
  wire [EL_FC_MISSES-1:0] own_fp_match_l1;
  wire [7:0] free_nodes;
  wire [5:0] free_misses;
  wire [2:0] free_parks;

  // a victim freed while a fill was deciding in L2 is seen again one cycle late
  reg lent_clear_late;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lent_clear_late <= 1'b0;
    else lent_clear_late <= victim_lent_clear;
  end

  wire retry_take_l1 = l1_valid && (l1_kind == EL_FCO_RETRY);

  el_fcache_own u_own (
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
      .due_set(l3_valid && w_due_set),
      .due_set_index(l3_set),
      .due_all((l3_valid && w_due_victim) || victim_lent_clear || lent_clear_late),
      .retry_taken(retry_take_l1),
      .retry_taken_index(l1_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W]),
      .vic_we(l3_valid && w_vic_we),
      .vic_index(w_vic),
      .vic_state(w_vic_state),
      .vic_fp(w_vic_fp),
      .vic_slot(w_vic_slot),
      .vic_key(w_vic_key),
      .vic_lend(w_vic_lend),
      .victim_ready_valid(victim_ready_valid),
      .victim_ready_index(victim_ready_index),
      .victim_lent_clear(victim_lent_clear),
      .victim_lent_index(victim_lent_index),
      .victim_data_ready(victim_data_ready),
      .push(l3_valid && w_push),
      .push_node(w_push_node),
      .link(l3_valid && w_link),
      .link_node(w_link_node),
      .pop(l3_valid && w_pop),
      .pop_node(w_pop_node),
      .miss_lend         (l3_valid && w_cmd && !w_cmd_data[EL_FCQ_FROM_VICT] &&
                          (w_cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] == EL_FCC_INSTALL)),
      .miss_lend_index(w_cmd_data[EL_FCQ_SRC_LSB+:EL_FC_MISS_W]),
      .fill_read(fill_read),
      .fill_read_index(fill_read_index),
      .miss_lent_view(miss_lent_view),
      .del_inc(l3_valid && w_del_inc),
      .del_dec(l3_valid && w_del_dec),
      .l1_fp(l1_op[EL_FCP_FP_LSB+:EL_FP_W]),
      .l1_fp_match(own_fp_match_l1),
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
      .vview_fp(vview_fp),
      .vview_slot(vview_slot),
      .vview_key(vview_key),
      .vview_lent(vview_lent),
      .node_free_view(node_free_view),
      .next_view(next_view),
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
  // Miss-entry keys: read in L1, write in L3
  // ==========================================================================
  reg [EL_FC_MISS_W-1:0] l1_mkey_index;
  integer match_index;
  always @* begin
    l1_mkey_index = l1_op[EL_FCP_OWNER_LSB+:EL_FC_MISS_W];
    if (l1_kind == EL_FCO_LOOKUP) begin
      l1_mkey_index = {EL_FC_MISS_W{1'b0}};
      for (match_index = EL_FC_MISSES - 1; match_index >= 0; match_index = match_index - 1) begin
        if (own_fp_match_l1[match_index]) l1_mkey_index = match_index[EL_FC_MISS_W-1:0];
      end
    end
  end

  wire [EL_KEY_W-1:0] mkey_rdata;
  el_ram_1r1w #(
      .WIDTH(EL_KEY_W),
      .DEPTH(EL_FC_MISSES)
  ) u_mkey (
      .clk  (clk),
      .re   (l1_valid),
      .raddr(l1_mkey_index),
      .rdata(mkey_rdata),
      .we   (l3_valid && w_mkey_we),
      .waddr(w_own[EL_FC_MISS_W-1:0]),
      .wdata(l3_key_op)
  );

  reg                    l2_mkey_valid;
  reg [EL_FC_MISS_W-1:0] l2_mkey_index;
  reg                    prev_mkey_valid;
  reg [EL_FC_MISS_W-1:0] prev_mkey_index;
  reg [    EL_KEY_W-1:0] prev_mkey;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_mkey_valid <= 1'b0;
    end else begin
      prev_mkey_valid <= l3_valid && w_mkey_we;
    end
  end

  always @(posedge clk) begin
    l2_mkey_valid   <= l1_valid;
    l2_mkey_index   <= l1_mkey_index;
    prev_mkey_index <= w_own[EL_FC_MISS_W-1:0];
    prev_mkey       <= l3_key_op;
  end

  // key of miss entry index as seen in L2: known, and its value
  function automatic mkey_known(input [EL_FC_MISS_W-1:0] index);
    mkey_known = (l3_valid && w_mkey_we && (w_own[EL_FC_MISS_W-1:0] == index)) ||
        (prev_mkey_valid && (prev_mkey_index == index)) ||
        (l2_mkey_valid && (l2_mkey_index == index));
  endfunction

  function automatic [EL_KEY_W-1:0] mkey_value(input [EL_FC_MISS_W-1:0] index);
    if (l3_valid && w_mkey_we && (w_own[EL_FC_MISS_W-1:0] == index)) mkey_value = l3_key_op;
    else if (prev_mkey_valid && (prev_mkey_index == index)) mkey_value = prev_mkey;
    else mkey_value = mkey_rdata;
  endfunction

  // ==========================================================================
  // Wait-list records: written in L3, read in L2 by replays
  // ==========================================================================
  wire [EL_FC_NODE_W-1:0] replay_head = view_head[l2_owner*EL_FC_NODE_W+:EL_FC_NODE_W];
  wire [    EL_PKT_W-1:0] pool_rdata;
  reg                     pool_fwd_valid;
  reg  [    EL_PKT_W-1:0] pool_fwd;

  el_ram_1r1w #(
      .WIDTH(EL_PKT_W),
      .DEPTH(EL_FC_NODES)
  ) u_pool (
      .clk  (clk),
      .re   (l2_valid && (l2_kind == EL_FCO_REPLAY)),
      .raddr(replay_head),
      .rdata(pool_rdata),
      .we   (l3_valid && w_push),
      .waddr(w_push_node),
      .wdata(l3_op[EL_FCP_PKT_LSB+:EL_PKT_W])
  );

  always @(posedge clk) begin
    pool_fwd_valid <= l3_valid && w_push && (w_push_node == replay_head);
    pool_fwd       <= l3_op[EL_FCP_PKT_LSB+:EL_PKT_W];
  end

  wire [EL_PKT_W-1:0] replay_record = pool_fwd_valid ? pool_fwd : pool_rdata;

  // ==========================================================================
  // L2 decision: way fields of the tag view
  // ==========================================================================
  reg [EL_FC_WAYS-1:0] t_valid;
  reg [EL_FC_WAYS-1:0] t_parked;
  reg [EL_FC_WAYS-1:0] t_closing;
  reg [EL_FC_WAYS-1:0] t_deleting;
  reg [EL_FC_WAYS-1:0] t_attached;
  reg [EL_FC_OWNER_W-1:0] t_owner[0:EL_FC_WAYS-1];
  reg [EL_FC_FP_HI_W-1:0] t_fp[0:EL_FC_WAYS-1];
  reg [EL_SLOT_W-1:0] t_slot[0:EL_FC_WAYS-1];
  reg [EL_FC_PINS_W-1:0] t_pins[0:EL_FC_WAYS-1];
  wire [2*EL_FC_WAYS-1:0] t_ranks = tag_view[EL_FC_RANK_LSB+:2*EL_FC_WAYS];

  reg [EL_FC_WAYS-1:0] way_fp_match;
  reg [EL_FC_WAYS-1:0] way_key_match;
  reg [EL_FC_WAYS-1:0] way_candidate;
  integer way_index;
  reg [EL_FCT_W-1:0] way_word;
  always @* begin
    for (way_index = 0; way_index < EL_FC_WAYS; way_index = way_index + 1) begin
      way_word = tag_view[way_index*EL_FCT_W+:EL_FCT_W];
      t_valid[way_index] = way_word[EL_FCT_VALID];
      t_parked[way_index] = way_word[EL_FCT_PARKED];
      t_closing[way_index] = way_word[EL_FCT_CLOSING];
      t_deleting[way_index] = way_word[EL_FCT_DELETING];
      t_attached[way_index] = way_word[EL_FCT_ATTACHED];
      t_owner[way_index] = way_word[EL_FCT_OWNER_LSB+:EL_FC_OWNER_W];
      t_fp[way_index] = way_word[EL_FCT_FP_LSB+:EL_FC_FP_HI_W];
      t_slot[way_index] = way_word[EL_FCT_SLOT_LSB+:EL_SLOT_W];
      t_pins[way_index] = way_word[EL_FCT_PINS_LSB+:EL_FC_PINS_W];
      way_fp_match[way_index] = t_valid[way_index] && !t_deleting[way_index] &&
          (t_fp[way_index] == l2_fp_hi);
      way_key_match[way_index] = key_view[way_index] == l2_key;
      way_candidate[way_index] = t_valid[way_index] && !t_parked[way_index] &&
          !t_closing[way_index] && !t_deleting[way_index] && !t_attached[way_index] &&
          (t_pins[way_index] == {EL_FC_PINS_W{1'b0}});
    end
  end

  // ==========================================================================
  // L2 decision: matches and free entries
  // ==========================================================================
  wire    [ EL_FC_WAYS-1:0] hit_vector = way_fp_match & way_key_match;
  wire                      way_collision = |(way_fp_match & ~way_key_match);

  reg     [EL_FC_WAY_W-1:0] hit_way;
  reg     [EL_FC_WAY_W-1:0] free_way;
  reg                       free_way_found;
  reg     [EL_FC_WAY_W-1:0] evict_way;
  reg                       evict_found;
  reg     [            1:0] evict_rank;
  integer                   scan_way;
  always @* begin
    hit_way        = {EL_FC_WAY_W{1'b0}};
    free_way       = {EL_FC_WAY_W{1'b0}};
    free_way_found = 1'b0;
    evict_way      = {EL_FC_WAY_W{1'b0}};
    evict_found    = 1'b0;
    evict_rank     = 2'd0;
    for (scan_way = EL_FC_WAYS - 1; scan_way >= 0; scan_way = scan_way - 1) begin
      if (hit_vector[scan_way]) hit_way = scan_way[EL_FC_WAY_W-1:0];
      if (!t_valid[scan_way]) begin
        free_way       = scan_way[EL_FC_WAY_W-1:0];
        free_way_found = 1'b1;
      end
    end
    for (scan_way = 0; scan_way < EL_FC_WAYS; scan_way = scan_way + 1) begin
      if (way_candidate[scan_way] && (!evict_found || (t_ranks[scan_way*2+:2] > evict_rank))) begin
        evict_way   = scan_way[EL_FC_WAY_W-1:0];
        evict_found = 1'b1;
        evict_rank  = t_ranks[scan_way*2+:2];
      end
    end
  end

  // miss entries holding the fingerprint
  reg     [ EL_FC_MISSES-1:0] miss_match;
  reg     [ EL_FC_MISS_W-1:0] miss_match_index;
  reg     [ EL_FC_MISS_W-1:0] free_miss;
  reg     [EL_FC_OWNER_W-1:0] free_park;
  reg                         owner_fp_hit;
  integer                     scan_owner;
  reg     [     EL_FCM_W-1:0] scan_state;
  always @* begin
    miss_match_index = {EL_FC_MISS_W{1'b0}};
    free_miss        = {EL_FC_MISS_W{1'b0}};
    free_park        = EL_FC_MISSES[EL_FC_OWNER_W-1:0];
    owner_fp_hit     = 1'b0;
    for (scan_owner = EL_FC_OWNERS - 1; scan_owner >= 0; scan_owner = scan_owner - 1) begin
      scan_state = view_state[scan_owner*EL_FCM_W+:EL_FCM_W];
      if ((scan_state != EL_FCM_FREE) && (view_fp[scan_owner*EL_FP_W+:EL_FP_W] == l2_fp))
        owner_fp_hit = 1'b1;
      if (scan_owner < EL_FC_MISSES) begin
        miss_match[scan_owner] = ((scan_state == EL_FCM_WAIT) || (scan_state == EL_FCM_HELD) ||
                                  (scan_state == EL_FCM_NOFLOW)) &&
            (view_fp[scan_owner*EL_FP_W+:EL_FP_W] == l2_fp);
        if (miss_match[scan_owner]) miss_match_index = scan_owner[EL_FC_MISS_W-1:0];
        if ((scan_state == EL_FCM_FREE) && !miss_lent_view[scan_owner])
          free_miss = scan_owner[EL_FC_MISS_W-1:0];
      end else if (scan_state == EL_FCM_FREE) begin
        free_park = scan_owner[EL_FC_OWNER_W-1:0];
      end
    end
  end

  wire miss_key_equal = mkey_known(miss_match_index) && (mkey_value(miss_match_index) == l2_key);

  // victim buffer
  reg [EL_FC_VICTIMS-1:0] victim_match;
  reg [EL_FC_VICTIM_W-1:0] victim_match_index;
  reg [EL_FC_VICTIM_W-1:0] free_victim;
  reg free_victim_found;
  reg victim_slot_hit;
  integer scan_victim;
  always @* begin
    victim_match_index = {EL_FC_VICTIM_W{1'b0}};
    free_victim        = {EL_FC_VICTIM_W{1'b0}};
    free_victim_found  = 1'b0;
    victim_slot_hit    = 1'b0;
    for (scan_victim = EL_FC_VICTIMS - 1; scan_victim >= 0; scan_victim = scan_victim - 1) begin
      victim_match[scan_victim] = (vview_state[scan_victim*2+:2] == EL_FCV_WRITING) &&
          (vview_fp[scan_victim*EL_FP_W+:EL_FP_W] == l2_fp) &&
          (vview_key[scan_victim*EL_KEY_W+:EL_KEY_W] == l2_key);
      if (victim_match[scan_victim]) victim_match_index = scan_victim[EL_FC_VICTIM_W-1:0];
      if ((vview_state[scan_victim*2+:2] == EL_FCV_FREE) && !vview_lent[scan_victim]) begin
        free_victim       = scan_victim[EL_FC_VICTIM_W-1:0];
        free_victim_found = 1'b1;
      end
      if ((vview_state[scan_victim*2+:2] != EL_FCV_FREE) &&
          (vview_slot[scan_victim*EL_SLOT_W+:EL_SLOT_W] == l2_slot))
        victim_slot_hit = 1'b1;
    end
  end

  // wait-list node
  reg [EL_FC_NODE_W-1:0] free_node;
  integer scan_node;
  always @* begin
    free_node = {EL_FC_NODE_W{1'b0}};
    for (scan_node = EL_FC_NODES - 1; scan_node >= 0; scan_node = scan_node - 1) begin
      if (node_free_view[scan_node]) free_node = scan_node[EL_FC_NODE_W-1:0];
    end
  end

  // ==========================================================================
  // L2 decision: records
  // ==========================================================================
  function automatic [EL_FCQ_W-1:0] make_cmd(
      input [EL_FCC_W-1:0] kind, input [EL_FLOW_W-1:0] flow, input [EL_LKS_W-1:0] status,
      input [EL_PKT_W-1:0] pkt, input evict, input [EL_FC_VICTIM_W-1:0] victim, input from_victim,
      input [EL_FC_MISS_W-1:0] source, input [EL_SLOT_W-1:0] slot, input [EL_FC_FP_HI_W-1:0] fp_hi);
    begin
      make_cmd = {EL_FCQ_W{1'b0}};
      make_cmd[EL_FCQ_KIND_LSB+:EL_FCC_W] = kind;
      make_cmd[EL_FCQ_FLOW_LSB+:EL_FLOW_W] = flow;
      make_cmd[EL_FCQ_STATUS_LSB+:EL_LKS_W] = status;
      make_cmd[EL_FCQ_PKT_LSB+:EL_PKT_W] = pkt;
      make_cmd[EL_FCQ_EVICT] = evict;
      make_cmd[EL_FCQ_VICTIM_LSB+:EL_FC_VICTIM_W] = victim;
      make_cmd[EL_FCQ_FROM_VICT] = from_victim;
      make_cmd[EL_FCQ_SRC_LSB+:EL_FC_MISS_W] = source;
      make_cmd[EL_FCQ_SLOT_LSB+:EL_SLOT_W] = slot;
      make_cmd[EL_FCQ_FP_LSB+:EL_FC_FP_HI_W] = fp_hi;
    end
  endfunction

  function automatic [EL_FCF_W-1:0] make_req(input [EL_FTQ_KIND_W-1:0] kind,
                                             input [EL_FTQ_TAG_W-1:0] tag, input [EL_FP_W-1:0] fp,
                                             input [EL_SLOT_W-1:0] slot);
    begin
      make_req = {EL_FCF_W{1'b0}};
      make_req[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = kind;
      make_req[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = tag;
      make_req[EL_FCF_FP_LSB+:EL_FP_W] = fp;
      make_req[EL_FCF_SLOT_LSB+:EL_SLOT_W] = slot;
    end
  endfunction

  // target owner of the operation
  reg  [ EL_FC_OWNER_W-1:0] target;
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

  always @* begin
    case (l2_kind)
      EL_FCO_LOOKUP: begin
        if (|hit_vector) target = t_owner[hit_way];
        else if (|miss_match) target = {1'b0, miss_match_index};
        else target = {1'b0, free_miss};
      end
      EL_FCO_TIMER: target = t_owner[l2_way];
      EL_FCO_PORT: begin
        if ((l2_portop == EL_FCOP_PARK) && !t_attached[l2_way]) target = free_park;
        else target = t_owner[l2_way];
      end
      default: target = l2_owner;
    endcase
  end

  // ==========================================================================
  // L2 decision
  // ==========================================================================
  reg [EL_FC_WAYS-1:0] n_valid;
  reg [EL_FC_WAYS-1:0] n_parked;
  reg [EL_FC_WAYS-1:0] n_closing;
  reg [EL_FC_WAYS-1:0] n_deleting;
  reg [EL_FC_WAYS-1:0] n_attached;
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

  // push the operation's record onto the target owner's list
  task automatic list_push;
    begin
      d_push      = 1'b1;
      d_push_node = free_node;
      d_link      = tgt_count != {EL_FC_COUNT_W{1'b0}};
      d_link_node = tgt_tail;
      d_own_we    = 1'b1;
      d_own_head  = (tgt_count == {EL_FC_COUNT_W{1'b0}}) ? free_node : tgt_head;
      d_own_tail  = free_node;
      d_own_count = tgt_count + 1'b1;
    end
  endtask

  always @* begin
    // defaults: nothing written
    for (build_way = 0; build_way < EL_FC_WAYS; build_way = build_way + 1) begin
      n_valid[build_way]    = t_valid[build_way];
      n_parked[build_way]   = t_parked[build_way];
      n_closing[build_way]  = t_closing[build_way];
      n_deleting[build_way] = t_deleting[build_way];
      n_attached[build_way] = t_attached[build_way];
      n_owner[build_way]    = t_owner[build_way];
      n_fp[build_way]       = t_fp[build_way];
      n_slot[build_way]     = t_slot[build_way];
      n_pins[build_way]     = t_pins[build_way];
    end
    n_ranks       = t_ranks;
    d_tag_we      = 1'b0;
    d_key_we      = 1'b0;
    d_key_way     = {EL_FC_WAY_W{1'b0}};
    d_key         = mkey_value(l2_owner[EL_FC_MISS_W-1:0]);
    d_own_we      = 1'b0;
    d_own         = target;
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
    d_link        = 1'b0;
    d_link_node   = tgt_tail;
    d_pop         = 1'b0;
    d_pop_node    = tgt_head;
    d_cmd         = 1'b0;
    d_cmd_data    = {EL_FCQ_W{1'b0}};
    d_cmd_pool    = 1'b0;
    d_req         = 1'b0;
    d_req_data    = {EL_FCF_W{1'b0}};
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
          if (t_parked[hit_way] || t_attached[hit_way]) begin
            list_push();
          end else begin
            d_tag_we = 1'b1;
            n_pins[hit_way] = t_pins[hit_way] + 1'b1;
            n_ranks = rank_touch(t_ranks, hit_way);
            d_cmd = 1'b1;
            d_cmd_data = make_cmd(EL_FCC_DELIVER, l2_handle, EL_LKS_HIT, l2_pkt, 1'b0, 2'd0, 1'b0,
                                  5'd0, 25'd0, 39'd0);
          end
        end else if (way_collision || ((|miss_match) && !miss_key_equal)) begin
          // fingerprint on chip with another key: refused like a table collision
          d_cnt[1] = 1'b1;
          d_cmd = 1'b1;
          d_cmd_data = make_cmd(
            EL_FCC_DELIVER,
            {EL_FLOW_W{1'b0}},
            EL_LKS_FULL,
            l2_pkt,
            1'b0,
            2'd0,
            1'b0,
            5'd0,
            25'd0,
            39'd0
          );
        end else if (|miss_match) begin
          d_cnt[1] = 1'b1;
          list_push();
        end else begin
          d_cnt[1] = 1'b1;
          list_push();
          d_mkey_we   = 1'b1;
          d_own_fp    = l2_fp;
          d_own_way   = {EL_FC_WAY_W{1'b0}};
          d_own_new   = 1'b0;
          d_own_head  = free_node;
          d_own_tail  = free_node;
          d_own_count = {{(EL_FC_COUNT_W - 1) {1'b0}}, 1'b1};
          d_link      = 1'b0;
          if (|victim_match) begin
            // take the context back from the victim buffer
            d_own_state = EL_FCM_HELD;
            d_own_slot = vview_slot[victim_match_index*EL_SLOT_W+:EL_SLOT_W];
            d_own_status = EL_LKS_HIT;
            d_own_vv = 1'b0;
            d_own_victim = victim_match_index;
            d_own_due = 1'b1;
            d_cmd = 1'b1;
            d_cmd_data = make_cmd(
              EL_FCC_COPY,
              {EL_FLOW_W{1'b0}},
              EL_LKS_HIT,
              l2_pkt,
              1'b0,
              victim_match_index,
              1'b0,
              free_miss,
              25'd0,
              39'd0
            );
            d_vic_we = 1'b1;
            d_vic = victim_match_index;
            d_vic_state = EL_FCV_DRAINED;
            d_vic_lend = 1'b1;
          end else begin
            d_own_state = EL_FCM_WAIT;
            d_own_vv = 1'b0;
            d_req = 1'b1;
            d_req_data = make_req(EL_FTQ_LOOKUP, {6'd0, free_miss}, l2_fp, {EL_SLOT_W{1'b0}});
            d_req_data[EL_FCF_KEY_LSB+:EL_KEY_W] = l2_key;
            d_req_data[EL_FCF_B1_LSB+:EL_BUCKET_W] = l2_op[EL_FCP_B1_LSB+:EL_BUCKET_W];
            d_req_data[EL_FCF_B2_LSB+:EL_BUCKET_W] = l2_op[EL_FCP_B2_LSB+:EL_BUCKET_W];
            d_req_data[EL_FCF_CREATE] = l2_op[EL_FCP_CREATE];
          end
        end
      end

      // ----------------------------------------------------------------------
      // Re-injected record on a pinned handle
      // ----------------------------------------------------------------------
      EL_FCO_REINJECT: begin
        if (t_valid[l2_way]) begin
          d_tag_we = 1'b1;
          n_pins[l2_way] = t_pins[l2_way] + 1'b1;
          d_cmd = 1'b1;
          d_cmd_data = make_cmd(EL_FCC_DELIVER, l2_handle, EL_LKS_HIT, l2_pkt, 1'b0, 2'd0, 1'b0,
                                5'd0, 25'd0, 39'd0);
        end
      end

      // ----------------------------------------------------------------------
      // Timer pseudo-packet from the resident sweep
      // ----------------------------------------------------------------------
      EL_FCO_TIMER: begin
        if (t_valid[l2_way] && !t_deleting[l2_way] && (t_fp[l2_way] == l2_fp_hi)) begin
          if (t_parked[l2_way] || t_attached[l2_way]) begin
            list_push();
          end else begin
            d_tag_we = 1'b1;
            n_pins[l2_way] = t_pins[l2_way] + 1'b1;
            d_cmd = 1'b1;
            d_cmd_data = make_cmd(EL_FCC_DELIVER, l2_handle, EL_LKS_HIT, l2_pkt, 1'b0, 2'd0, 1'b0,
                                  5'd0, 25'd0, 39'd0);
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
            n_attached[install_way] = tgt_count != {EL_FC_COUNT_W{1'b0}};
            n_owner[install_way] = target;
            n_fp[install_way] = tgt_fp[EL_FP_W-1:EL_CACHE_SET_W];
            n_slot[install_way] = install_slot;
            n_pins[install_way] = {EL_FC_PINS_W{1'b0}};
            n_ranks = rank_touch(t_ranks, install_way);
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
              EL_LKS_HIT,
              l2_pkt,
              install_evict,
              free_victim,
              tgt_vv,
              tgt_vv ? {3'd0, tgt_victim} : target[EL_FC_MISS_W-1:0],
              install_slot,
              39'd0
            );
            if (install_evict) begin
              d_cnt[2] = 1'b1;
              d_vic_we = 1'b1;
              d_vic = free_victim;
              d_vic_state = EL_FCV_WRITING;
              d_vic_fp = {t_fp[install_way], l2_set};
              d_vic_slot = t_slot[install_way];
              d_vic_key = key_view[install_way];
              d_req = 1'b1;
              d_req_data = make_req(EL_FTQ_WRITE, {9'd0, free_victim}, {t_fp[install_way], l2_set},
                                    t_slot[install_way]);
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
            n_pins[tgt_way] = t_pins[tgt_way] + 1'b1;
            if (tgt_count == {{(EL_FC_COUNT_W - 1) {1'b0}}, 1'b1}) n_attached[tgt_way] = 1'b0;
            d_cmd_data = make_cmd(
              EL_FCC_DELIVER,
              l2_handle,
              tgt_new ? EL_LKS_NEW : EL_LKS_HIT,
              l2_pkt,
              1'b0,
              2'd0,
              1'b0,
              5'd0,
              25'd0,
              39'd0
            );
          end else begin
            d_cmd_data = make_cmd(
              EL_FCC_DELIVER,
              {EL_FLOW_W{1'b0}},
              tgt_status,
              l2_pkt,
              1'b0,
              2'd0,
              1'b0,
              5'd0,
              25'd0,
              39'd0
            );
          end
        end
      end

      // ----------------------------------------------------------------------
      // Pin, unpin, park, unpark, close and reopen
      // ----------------------------------------------------------------------
      EL_FCO_PORT: begin
        if (t_valid[l2_way]) begin
          d_tag_we = 1'b1;
          case (l2_portop)
            EL_FCOP_PIN:    n_pins[l2_way] = t_pins[l2_way] + 1'b1;
            EL_FCOP_UNPIN: begin
              if (t_pins[l2_way] != {EL_FC_PINS_W{1'b0}}) n_pins[l2_way] = t_pins[l2_way] - 1'b1;
            end
            EL_FCOP_PARK: begin
              n_parked[l2_way] = 1'b1;
              d_own_we         = 1'b1;
              d_own_state      = EL_FCM_PARKED;
              if (!t_attached[l2_way]) begin
                n_attached[l2_way] = 1'b1;
                n_owner[l2_way]    = free_park;
                d_own_fp           = {t_fp[l2_way], l2_set};
                d_own_way          = l2_way;
                d_own_new          = 1'b0;
                d_own_vv           = 1'b0;
                d_own_count        = {EL_FC_COUNT_W{1'b0}};
              end
            end
            EL_FCOP_UNPARK: begin
              n_parked[l2_way] = 1'b0;
              if (t_attached[l2_way]) begin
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
            EL_FCOP_REOPEN: n_closing[l2_way] = 1'b0;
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
        d_probe_hit = owner_fp_hit || victim_slot_hit ||
            (t_valid[0] && (t_slot[0] == l2_slot)) || (t_valid[1] && (t_slot[1] == l2_slot)) ||
            (t_valid[2] && (t_slot[2] == l2_slot)) || (t_valid[3] && (t_slot[3] == l2_slot));
      end

      // ----------------------------------------------------------------------
      // Resident sweep step
      // ----------------------------------------------------------------------
      EL_FCO_SWEEP: begin
        if (t_valid[l2_way] && !t_deleting[l2_way] && !t_closing[l2_way]) begin
          d_cmd = 1'b1;
          d_cmd_data = make_cmd(EL_FCC_SWEEP, l2_handle, EL_LKS_HIT, l2_pkt, 1'b0, 2'd0, 1'b0, 5'd0,
                                25'd0, t_fp[l2_way]);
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
      d_req_data =
          make_req(EL_FTQ_DELETE, {l2_set, l2_way}, {t_fp[l2_way], l2_set}, t_slot[l2_way]);
    end

    // set word
    for (build_way = 0; build_way < EL_FC_WAYS; build_way = build_way + 1) begin
      d_tag[build_way*EL_FCT_W+:EL_FCT_W] = {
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
    w_link <= d_link;
    w_link_node <= d_link_node;
    w_pop <= d_pop;
    w_pop_node <= d_pop_node;
    w_cmd <= d_cmd;
    w_cmd_data <= d_cmd_data;
    w_cmd_pool <= d_cmd_pool;
    w_req <= d_req;
    w_req_data <= d_req_data;
    w_probe <= d_probe;
    w_probe_hit <= d_probe_hit;
    w_cnt <= d_cnt;
    w_due_set <= d_due_set;
    w_due_victim <= d_due_victim;
    w_del_inc <= d_del_inc;
    w_del_dec <= d_del_dec;
  end

  // ==========================================================================
  // L3 outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid    <= 1'b0;
      req_valid    <= 1'b0;
      probe_rvalid <= 1'b0;
      cnt_inc      <= 3'd0;
    end else begin
      cmd_valid    <= l3_valid && w_cmd;
      req_valid    <= l3_valid && w_req;
      probe_rvalid <= l3_valid && w_probe;
      cnt_inc      <= l3_valid ? w_cnt : 3'd0;
    end
  end

  always @(posedge clk) begin
    cmd_data <= w_cmd_data;
    if (w_cmd_pool) cmd_data[EL_FCQ_PKT_LSB+:EL_PKT_W] <= replay_record;
    req_data  <= w_req_data;
    probe_hit <= w_probe_hit;
  end

  // ==========================================================================
  // Issue support
  // ==========================================================================
  wire l1_lookup = l1_valid && (l1_kind == EL_FCO_LOOKUP);
  wire l2_lookup = l2_valid && (l2_kind == EL_FCO_LOOKUP);
  wire l3_lookup = l3_valid && (l3_kind == EL_FCO_LOOKUP);
  wire l1_pusher = l1_valid && ((l1_kind == EL_FCO_LOOKUP) || (l1_kind == EL_FCO_TIMER));
  wire l2_pusher = l2_valid && ((l2_kind == EL_FCO_LOOKUP) || (l2_kind == EL_FCO_TIMER));
  wire l3_pusher = l3_valid && ((l3_kind == EL_FCO_LOOKUP) || (l3_kind == EL_FCO_TIMER));
  wire l1_park = l1_valid && (l1_kind == EL_FCO_PORT) &&
      (l1_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W] == EL_FCOP_PARK);
  wire l2_park = l2_valid && (l2_kind == EL_FCO_PORT) && (l2_portop == EL_FCOP_PARK);
  wire l3_park = l3_valid && (l3_kind == EL_FCO_PORT) &&
      (l3_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W] == EL_FCOP_PARK);

  wire [2:0] lookups_in_flight = {2'd0, l1_lookup} + {2'd0, l2_lookup} + {2'd0, l3_lookup};
  wire [2:0] pushers_in_flight = {2'd0, l1_pusher} + {2'd0, l2_pusher} + {2'd0, l3_pusher};
  wire [2:0] parks_in_flight = {2'd0, l1_park} + {2'd0, l2_park} + {2'd0, l3_park};

  // one lookup beyond those in flight must still find a free entry and node
  assign lookup_room = free_misses > {3'd0, lookups_in_flight};
  assign node_room   = free_nodes > {5'd0, pushers_in_flight};
  assign park_room   = free_parks > parks_in_flight;

  // one replay or retry per owner in flight
  wire [EL_FC_OWNERS-1:0] owner_in_flight;
  genvar flight_index;
  generate
    for (
        flight_index = 0; flight_index < EL_FC_OWNERS; flight_index = flight_index + 1
    ) begin : g_flight
      assign owner_in_flight[flight_index] =
          (l1_valid && ((l1_kind == EL_FCO_REPLAY) || (l1_kind == EL_FCO_RETRY)) &&
           (l1_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W] == flight_index)) ||
          (l2_valid && ((l2_kind == EL_FCO_REPLAY) || (l2_kind == EL_FCO_RETRY)) &&
           (l2_owner == flight_index)) ||
          (l3_valid && ((l3_kind == EL_FCO_REPLAY) || (l3_kind == EL_FCO_RETRY)) &&
           (l3_owner == flight_index));
    end
  endgenerate

  wire [EL_FC_OWNERS-1:0] replay_ready = own_replay & ~owner_in_flight;
  wire [EL_FC_OWNERS-1:0] retry_ready = own_held_due & ~owner_in_flight;

  reg [EL_FC_OWNER_W-1:0] replay_pick;
  reg [EL_FC_OWNER_W-1:0] retry_pick;
  integer pick_index;
  always @* begin
    replay_pick = {EL_FC_OWNER_W{1'b0}};
    retry_pick  = {EL_FC_OWNER_W{1'b0}};
    for (pick_index = EL_FC_OWNERS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (replay_ready[pick_index]) replay_pick = pick_index[EL_FC_OWNER_W-1:0];
      if (retry_ready[pick_index]) retry_pick = pick_index[EL_FC_OWNER_W-1:0];
    end
  end

  assign replay_valid = |replay_ready;
  assign replay_owner = replay_pick;
  assign replay_set = own_set[replay_pick*EL_CACHE_SET_W+:EL_CACHE_SET_W];
  assign retry_valid = |retry_ready;
  assign retry_owner = retry_pick;
  assign retry_set = own_set[retry_pick*EL_CACHE_SET_W+:EL_CACHE_SET_W];

  assign rsp_set = (rsp_kind == EL_FTQ_LOOKUP) ?
      own_set[rsp_tag[EL_FC_OWNER_W-1:0]*EL_CACHE_SET_W+:EL_CACHE_SET_W] :
      (rsp_kind == EL_FTQ_DELETE) ? rsp_tag[EL_FLOW_W-1:EL_FC_WAY_W] : {EL_CACHE_SET_W{1'b0}};

  assign ops_in_flight = {2'd0, l1_valid} + {2'd0, l2_valid} + {2'd0, l3_valid} + {2'd0, cmd_valid};

  assign idle = !init_busy && !l1_valid && !l2_valid && !l3_valid && !(|own_busy) &&
      (vview_state == {(2 * EL_FC_VICTIMS) {1'b0}}) && (delete_view == {EL_FC_DELETE_W{1'b0}}) &&
      !cmd_valid && !req_valid;

endmodule
