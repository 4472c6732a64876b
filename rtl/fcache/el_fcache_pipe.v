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
  wire [ EL_FC_OWNER_W-1:0] l2_owner = l2_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W];
  wire [     EL_FCOP_W-1:0] l2_portop = l2_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W];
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
  reg                       w_push_create;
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
  wire                      d_tag_we;
  wire [   EL_FC_SET_W-1:0] d_tag;
  wire                      d_key_we;
  wire [   EL_FC_WAY_W-1:0] d_key_way;
  wire [      EL_KEY_W-1:0] d_key;
  wire                      d_own_we;
  wire [ EL_FC_OWNER_W-1:0] d_own;
  wire [      EL_FCM_W-1:0] d_own_state;
  wire [       EL_FP_W-1:0] d_own_fp;
  wire [   EL_FC_WAY_W-1:0] d_own_way;
  wire [     EL_SLOT_W-1:0] d_own_slot;
  wire [      EL_LKS_W-1:0] d_own_status;
  wire                      d_own_new;
  wire                      d_own_vv;
  wire [EL_FC_VICTIM_W-1:0] d_own_victim;
  wire [  EL_FC_NODE_W-1:0] d_own_head;
  wire [  EL_FC_NODE_W-1:0] d_own_tail;
  wire [ EL_FC_COUNT_W-1:0] d_own_count;
  wire                      d_own_due;
  wire                      d_mkey_we;
  wire                      d_vic_we;
  wire [EL_FC_VICTIM_W-1:0] d_vic;
  wire [               1:0] d_vic_state;
  wire [       EL_FP_W-1:0] d_vic_fp;
  wire [     EL_SLOT_W-1:0] d_vic_slot;
  wire [      EL_KEY_W-1:0] d_vic_key;
  wire                      d_vic_lend;
  wire                      d_push;
  wire [  EL_FC_NODE_W-1:0] d_push_node;
  wire                      d_push_create;
  wire                      d_link;
  wire [  EL_FC_NODE_W-1:0] d_link_node;
  wire                      d_pop;
  wire [  EL_FC_NODE_W-1:0] d_pop_node;
  wire                      d_cmd;
  wire [      EL_FCQ_W-1:0] d_cmd_data;
  wire                      d_cmd_pool;
  wire                      d_req;
  wire [      EL_FCF_W-1:0] d_req_data;
  wire                      d_probe;
  wire                      d_probe_hit;
  wire [               2:0] d_cnt;
  wire                      d_due_set;
  wire                      d_due_victim;
  wire                      d_del_inc;
  wire                      d_del_dec;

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
  wire [EL_FC_WAYS*EL_KEY_W-1:0] key_view_flat = {
    key_view[3], key_view[2], key_view[1], key_view[0]
  };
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
  wire [EL_FC_NODES-1:0] node_create_view;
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
      .push_create(w_push_create),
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
      .node_create_view(node_create_view),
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

  wire [EL_FC_MKEY_W-1:0] mkey_rdata;
  wire [EL_FC_MKEY_W-1:0] l3_mkey = {
    l3_op[EL_FCP_B2_LSB+:EL_BUCKET_W], l3_op[EL_FCP_B1_LSB+:EL_BUCKET_W], l3_key_op
  };
  el_ram_1r1w #(
      .WIDTH(EL_FC_MKEY_W),
      .DEPTH(EL_FC_MISSES)
  ) u_mkey (
      .clk  (clk),
      .re   (l1_valid),
      .raddr(l1_mkey_index),
      .rdata(mkey_rdata),
      .we   (l3_valid && w_mkey_we),
      .waddr(w_own[EL_FC_MISS_W-1:0]),
      .wdata(l3_mkey)
  );

  reg                    l2_mkey_valid;
  reg [EL_FC_MISS_W-1:0] l2_mkey_index;
  reg                    prev_mkey_valid;
  reg [EL_FC_MISS_W-1:0] prev_mkey_index;
  reg [EL_FC_MKEY_W-1:0] prev_mkey;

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
    prev_mkey       <= l3_mkey;
  end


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
  // L2 decision
  // ==========================================================================
  el_fcache_decide u_decide (
      .l2_valid       (l2_valid),
      .l2_op          (l2_op),
      .tag_view       (tag_view),
      .key_view       (key_view_flat),
      .l3_mkey_we     (l3_valid && w_mkey_we),
      .l3_mkey_index  (w_own[EL_FC_MISS_W-1:0]),
      .l3_mkey        (l3_mkey),
      .prev_mkey_valid(prev_mkey_valid),
      .prev_mkey_index(prev_mkey_index),
      .prev_mkey      (prev_mkey),
      .l2_mkey_valid  (l2_mkey_valid),
      .l2_mkey_index  (l2_mkey_index),
      .mkey_rdata     (mkey_rdata),
      .view_state     (view_state),
      .view_fp        (view_fp),
      .view_way       (view_way),
      .view_slot      (view_slot),
      .view_status    (view_status),
      .view_new       (view_new),
      .view_vv        (view_vv),
      .view_victim    (view_victim),
      .view_head      (view_head),
      .view_tail      (view_tail),
      .view_count     (view_count),
      .vview_state    (vview_state),
      .vview_fp       (vview_fp),
      .vview_slot     (vview_slot),
      .vview_key      (vview_key),
      .vview_lent     (vview_lent),
      .node_free_view (node_free_view),
      .next_view      (next_view),
      .node_create_view(node_create_view),
      .delete_view    (delete_view),
      .miss_lent_view (miss_lent_view),
      .d_tag_we       (d_tag_we),
      .d_tag          (d_tag),
      .d_key_we       (d_key_we),
      .d_key_way      (d_key_way),
      .d_key          (d_key),
      .d_own_we       (d_own_we),
      .d_own          (d_own),
      .d_own_state    (d_own_state),
      .d_own_fp       (d_own_fp),
      .d_own_way      (d_own_way),
      .d_own_slot     (d_own_slot),
      .d_own_status   (d_own_status),
      .d_own_new      (d_own_new),
      .d_own_vv       (d_own_vv),
      .d_own_victim   (d_own_victim),
      .d_own_head     (d_own_head),
      .d_own_tail     (d_own_tail),
      .d_own_count    (d_own_count),
      .d_own_due      (d_own_due),
      .d_mkey_we      (d_mkey_we),
      .d_vic_we       (d_vic_we),
      .d_vic          (d_vic),
      .d_vic_state    (d_vic_state),
      .d_vic_fp       (d_vic_fp),
      .d_vic_slot     (d_vic_slot),
      .d_vic_key      (d_vic_key),
      .d_vic_lend     (d_vic_lend),
      .d_push         (d_push),
      .d_push_node    (d_push_node),
      .d_push_create  (d_push_create),
      .d_link         (d_link),
      .d_link_node    (d_link_node),
      .d_pop          (d_pop),
      .d_pop_node     (d_pop_node),
      .d_cmd          (d_cmd),
      .d_cmd_data     (d_cmd_data),
      .d_cmd_pool     (d_cmd_pool),
      .d_req          (d_req),
      .d_req_data     (d_req_data),
      .d_probe        (d_probe),
      .d_probe_hit    (d_probe_hit),
      .d_cnt          (d_cnt),
      .d_due_set      (d_due_set),
      .d_due_victim   (d_due_victim),
      .d_del_inc      (d_del_inc),
      .d_del_dec      (d_del_dec)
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
