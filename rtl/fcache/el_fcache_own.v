// ============================================================================
// el_fcache_own.v : miss, park, victim and wait-list node state
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_own #(
    parameter integer MISSES       = EL_FC_MISSES,
    parameter integer PARKS        = EL_FC_PARKS,
    parameter integer OWNERS       = EL_FC_OWNERS,
    parameter integer VICTIMS      = EL_FC_VICTIMS,
    parameter integer NODES        = EL_FC_NODES,
    parameter integer OWNER_W      = EL_FC_OWNER_W,
    parameter integer MISS_W       = EL_FC_MISS_W,
    parameter integer VICTIM_W     = EL_FC_VICTIM_W,
    parameter integer NODE_W       = EL_FC_NODE_W,
    parameter integer COUNT_W      = EL_FC_COUNT_W,
    parameter integer WAY_W        = EL_FC_WAY_W,
    parameter integer SET_W        = EL_CACHE_SET_W,
    parameter integer FP_W         = EL_FP_W,
    parameter integer SLOT_W       = EL_SLOT_W,
    parameter integer DELETES      = EL_FC_DELETES,
    // derived, never set by an instance
    parameter integer DELETE_W     = $clog2(DELETES + 1),
    parameter integer PARK_COUNT_W = $clog2(PARKS + 1),
    parameter integer MISS_COUNT_W = $clog2(MISSES + 1),
    parameter integer NODE_COUNT_W = $clog2(NODES + 1)
) (
    input wire clk,
    input wire rst_n,

    // owner write from L3
    input wire                we,
    input wire [ OWNER_W-1:0] w_index,
    input wire [EL_FCM_W-1:0] w_state,
    input wire [    FP_W-1:0] w_fp,
    input wire [   WAY_W-1:0] w_way,
    input wire [  SLOT_W-1:0] w_slot,
    input wire [EL_LKS_W-1:0] w_status,
    input wire                w_new,
    input wire                w_vv,
    input wire [VICTIM_W-1:0] w_victim,
    input wire [  NODE_W-1:0] w_head,
    input wire [  NODE_W-1:0] w_tail,
    input wire [ COUNT_W-1:0] w_count,
    input wire                w_due,
    // a list write changes only the head, tail and count
    input wire                w_list,

    // retry hints
    input wire               due_set,
    input wire [  SET_W-1:0] due_set_index,
    input wire               due_all,
    input wire               retry_taken,
    input wire [OWNER_W-1:0] retry_taken_index,

    // victim write from L3 and context-store events
    input  wire                vic_we,
    input  wire [VICTIM_W-1:0] vic_index,
    input  wire [         1:0] vic_state,
    input  wire [    FP_W-1:0] vic_fp,
    input  wire                vic_lend,
    input  wire                victim_ready_valid,
    input  wire [VICTIM_W-1:0] victim_ready_index,
    input  wire                victim_lent_clear,
    input  wire [VICTIM_W-1:0] victim_lent_index,
    output wire [ VICTIMS-1:0] victim_data_ready,

    // wait-list nodes
    input wire              push,
    input wire [NODE_W-1:0] push_node,
    input wire              push_create,
    input wire              link,
    input wire [NODE_W-1:0] link_node,
    input wire              pop,
    input wire [NODE_W-1:0] pop_node,

    // fill data still to be read by an install
    input  wire              miss_lend,
    input  wire [MISS_W-1:0] miss_lend_index,
    input  wire              fill_read,
    input  wire [MISS_W-1:0] fill_read_index,
    output wire [MISSES-1:0] miss_lent_view,

    // outstanding deletes
    input wire del_inc,
    input wire del_dec,

    // L1 fingerprint match of miss entries
    input  wire [   FP_W-1:0] l1_fp,
    input  wire [OWNER_W-1:0] l1_owner,
    output wire [ MISSES-1:0] l1_fp_match,
    output wire [VICTIMS-1:0] l1_victim_match,

    // L2 fingerprint compares through the L3 write of this cycle
    input  wire [   FP_W-1:0] l2_fp,
    output wire [ OWNERS-1:0] l2_owner_fp_equal,
    output wire [VICTIMS-1:0] l2_victim_fp_equal,

    // L2 views
    output wire [OWNERS*EL_FCM_W-1:0] view_state,
    output wire [    OWNERS*FP_W-1:0] view_fp,
    output wire [   OWNERS*WAY_W-1:0] view_way,
    output wire [  OWNERS*SLOT_W-1:0] view_slot,
    output wire [OWNERS*EL_LKS_W-1:0] view_status,
    output wire [         OWNERS-1:0] view_new,
    output wire [         OWNERS-1:0] view_vv,
    output wire [OWNERS*VICTIM_W-1:0] view_victim,
    output wire [  OWNERS*NODE_W-1:0] view_head,
    output wire [  OWNERS*NODE_W-1:0] view_tail,
    output wire [ OWNERS*COUNT_W-1:0] view_count,
    output wire [      VICTIMS*2-1:0] vview_state,
    output wire [        VICTIMS-1:0] vview_lent,
    output wire [          NODES-1:0] node_free_view,
    output wire [         NODE_W-1:0] replay_next,
    output wire                       replay_next_create,
    output wire [       DELETE_W-1:0] delete_view,

    // issue support
    output wire [      OWNERS-1:0] own_busy,
    output wire [      OWNERS-1:0] own_held_due,
    output wire [      OWNERS-1:0] own_replay,
    output wire [OWNERS*SET_W-1:0] own_set,
    output reg  [NODE_COUNT_W-1:0] free_nodes,
    output reg  [MISS_COUNT_W-1:0] free_misses,
    output reg  [PARK_COUNT_W-1:0] free_parks
);

  // ==========================================================================
  // Owner entries
  // ==========================================================================
  reg  [EL_FCM_W-1:0] own_state                      [0:OWNERS-1];
  reg  [    FP_W-1:0] own_fp                         [0:OWNERS-1];
  reg  [   WAY_W-1:0] own_way                        [0:OWNERS-1];
  reg  [  SLOT_W-1:0] own_slot                       [0:OWNERS-1];
  reg  [EL_LKS_W-1:0] own_status                     [0:OWNERS-1];
  reg  [  OWNERS-1:0] own_new;
  reg  [  OWNERS-1:0] own_vv;
  reg  [VICTIM_W-1:0] own_victim                     [0:OWNERS-1];
  reg  [  NODE_W-1:0] own_head                       [0:OWNERS-1];
  reg  [  NODE_W-1:0] own_tail                       [0:OWNERS-1];
  reg  [ COUNT_W-1:0] own_count                      [0:OWNERS-1];
  reg  [  OWNERS-1:0] own_due;

  wire                w_fp_equal = w_fp == l2_fp;
  wire                vic_fp_equal = vic_fp == l2_fp;

  genvar owner_index;
  generate
    for (owner_index = 0; owner_index < OWNERS; owner_index = owner_index + 1) begin : g_owner
      wire owner_write = we && (w_index == owner_index);
      wire owner_fields = owner_write && !w_list;
      wire [EL_FCM_W-1:0] state_next = owner_fields ? w_state : own_state[owner_index];
      wire [FP_W-1:0] fp_next = owner_fields ? w_fp : own_fp[owner_index];
      wire due_event = (due_set && (fp_next[SET_W-1:0] == due_set_index)) || due_all;
      wire due_keep = owner_write ? w_due :
          (own_due[owner_index] && !(retry_taken && (retry_taken_index == owner_index)));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          own_state[owner_index] <= EL_FCM_FREE;
          own_due[owner_index]   <= 1'b0;
        end else begin
          own_state[owner_index] <= state_next;
          own_due[owner_index]   <= (due_keep || due_event) && (state_next == EL_FCM_HELD);
        end
      end

      always @(posedge clk) begin
        if (owner_fields) begin
          own_fp[owner_index]     <= w_fp;
          own_way[owner_index]    <= w_way;
          own_slot[owner_index]   <= w_slot;
          own_status[owner_index] <= w_status;
          own_new[owner_index]    <= w_new;
          own_vv[owner_index]     <= w_vv;
          own_victim[owner_index] <= w_victim;
        end
        if (owner_write) begin
          own_head[owner_index]  <= w_head;
          own_tail[owner_index]  <= w_tail;
          own_count[owner_index] <= w_count;
        end
      end

      // Views with the L3 write of this cycle
      assign view_state[owner_index*EL_FCM_W+:EL_FCM_W] = state_next;
      assign view_fp[owner_index*FP_W+:FP_W] = fp_next;
      assign l2_owner_fp_equal[owner_index] =
          owner_fields ? w_fp_equal : (own_fp[owner_index] == l2_fp);
      assign view_way[owner_index*WAY_W+:WAY_W] = owner_fields ? w_way : own_way[owner_index];
      assign view_slot[owner_index*SLOT_W+:SLOT_W] = owner_fields ? w_slot : own_slot[owner_index];
      assign view_status[owner_index*EL_LKS_W+:EL_LKS_W] =
          owner_fields ? w_status : own_status[owner_index];
      assign view_new[owner_index] = owner_fields ? w_new : own_new[owner_index];
      assign view_vv[owner_index] = owner_fields ? w_vv : own_vv[owner_index];
      assign view_victim[owner_index*VICTIM_W+:VICTIM_W] =
          owner_fields ? w_victim : own_victim[owner_index];
      assign view_head[owner_index*NODE_W+:NODE_W] = owner_write ? w_head : own_head[owner_index];
      assign view_tail[owner_index*NODE_W+:NODE_W] = owner_write ? w_tail : own_tail[owner_index];
      assign view_count[owner_index*COUNT_W+:COUNT_W] =
          owner_write ? w_count : own_count[owner_index];

      assign own_busy[owner_index] = own_state[owner_index] != EL_FCM_FREE;
      assign own_held_due[owner_index] = (own_state[owner_index] == EL_FCM_HELD) &&
          own_due[owner_index];
      assign own_replay[owner_index] = ((own_state[owner_index] == EL_FCM_REPLAY) ||
          (own_state[owner_index] == EL_FCM_NOFLOW)) && (own_count[owner_index] != 0);
      assign own_set[owner_index*SET_W+:SET_W] = own_fp[owner_index][SET_W-1:0];

      if (owner_index < MISSES) begin : g_match
        assign l1_fp_match[owner_index] = ((own_state[owner_index] == EL_FCM_WAIT) ||
            (own_state[owner_index] == EL_FCM_HELD) ||
            (own_state[owner_index] == EL_FCM_NOFLOW)) && (own_fp[owner_index] == l1_fp);
      end
    end
  endgenerate

  // ==========================================================================
  // Fill data lent to an install
  // ==========================================================================
  reg [MISSES-1:0] miss_lent;
  wire [MISSES-1:0] lend_mask = miss_lend ?
      ({{(MISSES - 1) {1'b0}}, 1'b1} << miss_lend_index) : {MISSES{1'b0}};
  wire [MISSES-1:0] read_mask = fill_read ?
      ({{(MISSES - 1) {1'b0}}, 1'b1} << fill_read_index) : {MISSES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_lent <= {MISSES{1'b0}};
    end else begin
      miss_lent <= (miss_lent & ~read_mask) | lend_mask;
    end
  end

  assign miss_lent_view = miss_lent | lend_mask;

  // Free entries are counted into registers, so the issue credits see last
  // cycle's count; the credit stage counts the lookups and parks that left L3
  // in that cycle as still in flight.
  reg     [MISS_COUNT_W-1:0] free_miss_count;
  reg     [PARK_COUNT_W-1:0] free_park_count;
  integer                    count_index;
  always @* begin
    free_miss_count = {MISS_COUNT_W{1'b0}};
    free_park_count = {PARK_COUNT_W{1'b0}};
    for (count_index = 0; count_index < OWNERS; count_index = count_index + 1) begin
      if (own_state[count_index] == EL_FCM_FREE) begin
        if (count_index < MISSES) begin
          if (!miss_lent[count_index]) free_miss_count = free_miss_count + 1'b1;
        end else begin
          free_park_count = free_park_count + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_misses <= MISSES[MISS_COUNT_W-1:0];
      free_parks  <= PARKS[PARK_COUNT_W-1:0];
    end else begin
      free_misses <= free_miss_count;
      free_parks  <= free_park_count;
    end
  end

  // ==========================================================================
  // Victim buffer: state and fingerprint searched here, key and slot in RAM
  // ==========================================================================
  reg [        1:0] vic_state_q [0:VICTIMS-1];
  reg [   FP_W-1:0] vic_fp_q    [0:VICTIMS-1];
  reg [VICTIMS-1:0] vic_lent_q;
  reg [VICTIMS-1:0] vic_ready_q;

  genvar victim_index;
  generate
    for (victim_index = 0; victim_index < VICTIMS; victim_index = victim_index + 1) begin : g_victim
      wire victim_write = vic_we && (vic_index == victim_index);
      wire victim_alloc = victim_write && (vic_state == EL_FCV_WRITING);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vic_state_q[victim_index] <= EL_FCV_FREE;
          vic_lent_q[victim_index]  <= 1'b0;
          vic_ready_q[victim_index] <= 1'b0;
        end else begin
          if (victim_write) vic_state_q[victim_index] <= vic_state;
          if (victim_write && vic_lend) vic_lent_q[victim_index] <= 1'b1;
          else if (victim_lent_clear && (victim_lent_index == victim_index))
            vic_lent_q[victim_index] <= 1'b0;
          if (victim_alloc) vic_ready_q[victim_index] <= 1'b0;
          else if (victim_ready_valid && (victim_ready_index == victim_index))
            vic_ready_q[victim_index] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (victim_alloc) vic_fp_q[victim_index] <= vic_fp;
      end

      assign vview_state[victim_index*2+:2] = victim_write ? vic_state : vic_state_q[victim_index];
      assign l2_victim_fp_equal[victim_index] =
          victim_alloc ? vic_fp_equal : (vic_fp_q[victim_index] == l2_fp);
      assign vview_lent[victim_index] = vic_lent_q[victim_index] || (victim_write && vic_lend);
      assign victim_data_ready[victim_index] = vic_ready_q[victim_index];
      assign l1_victim_match[victim_index] = (vic_state_q[victim_index] == EL_FCV_WRITING) &&
          (vic_fp_q[victim_index] == l1_fp);
    end
  endgenerate

  // ==========================================================================
  // Wait-list nodes
  // ==========================================================================
  reg [NODES-1:0] node_free;
  reg [NODE_W-1:0] node_next[0:NODES-1];

  wire [NODES-1:0] push_mask = push ? ({{(NODES - 1) {1'b0}}, 1'b1} << push_node) : {NODES{1'b0}};
  wire [NODES-1:0] pop_mask = pop ? ({{(NODES - 1) {1'b0}}, 1'b1} << pop_node) : {NODES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_free <= {NODES{1'b1}};
    end else begin
      node_free <= (node_free & ~push_mask) | pop_mask;
    end
  end

  // create flag of each waiting record, for a lookup repeated after a refusal
  reg [NODES-1:0] node_create;

  always @(posedge clk) begin
    if (link) node_next[link_node] <= push_node;
    if (push) node_create[push_node] <= push_create;
  end

  wire [NODES-1:0] node_create_view;
  wire [NODES*NODE_W-1:0] next_view;

  assign node_free_view = (node_free & ~push_mask) | pop_mask;
  assign node_create_view = push ? ((node_create & ~push_mask) | (push_create ? push_mask : {NODES{1'b0}})) :
      node_create;

  genvar node_index;
  generate
    for (node_index = 0; node_index < NODES; node_index = node_index + 1) begin : g_node
      assign next_view[node_index*NODE_W+:NODE_W] =
          (link && (link_node == node_index)) ? push_node : node_next[node_index];
    end
  endgenerate

  // The node after the head of a replaying list is looked up while the
  // replay is in L1. Its head cannot change before L2, because the owner has
  // no other replay in flight and a push to a list that is not empty keeps
  // the head, so only a link or push of the next cycle is applied in L2.
  wire [NODE_W-1:0] l1_head = view_head[l1_owner*NODE_W+:NODE_W];
  wire [NODE_W-1:0] l1_next = next_view[l1_head*NODE_W+:NODE_W];
  reg  [NODE_W-1:0] replay_head_q;
  reg  [NODE_W-1:0] replay_next_q;
  reg               replay_create_q;

  always @(posedge clk) begin
    replay_head_q   <= l1_head;
    replay_next_q   <= l1_next;
    replay_create_q <= node_create_view[l1_next];
  end

  assign replay_next = (link && (link_node == replay_head_q)) ? push_node : replay_next_q;
  assign replay_next_create = (push && (push_node == replay_next)) ? push_create : replay_create_q;

  // free node count kept beside the flags, so the issue credit needs no adder tree
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_nodes <= NODES[NODE_COUNT_W-1:0];
    end else begin
      free_nodes <= free_nodes - {{(NODE_COUNT_W - 1) {1'b0}}, push} +
          {{(NODE_COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // ==========================================================================
  // Outstanding deletes
  // ==========================================================================
  reg [DELETE_W-1:0] delete_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delete_count <= {DELETE_W{1'b0}};
    end else begin
      delete_count <= delete_view;
    end
  end

  assign delete_view = delete_count + {{(DELETE_W - 1) {1'b0}}, del_inc} -
      {{(DELETE_W - 1) {1'b0}}, del_dec};

endmodule
