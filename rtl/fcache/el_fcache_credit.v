// ============================================================================
// el_fcache_credit.v : issue credits and replay and retry picks
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_credit #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer PARKS = EL_FC_PARKS,
    parameter integer OWNERS = EL_FC_OWNERS,
    parameter integer NODES = EL_FC_NODES,
    parameter integer OWNER_W = EL_FC_OWNER_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer KEY_W = EL_KEY_W,
    parameter integer BUCKET_W = EL_BUCKET_W,
    parameter integer FLOW_W = SET_W + WAY_W,
    // derived, never set by an instance
    parameter integer PARK_COUNT_W = $clog2(PARKS + 1),
    parameter integer MISS_COUNT_W = $clog2(MISSES + 1),
    parameter integer NODE_COUNT_W = $clog2(NODES + 1),
    parameter integer FCP_W = EL_FCP_W + (SET_W - EL_CACHE_SET_W) + (WAY_W - EL_FC_WAY_W) +
        (OWNER_W - EL_FC_OWNER_W) + (SLOT_W - EL_SLOT_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (FP_W - EL_FP_W) + (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W)
) (
    input wire clk,
    input wire rst_n,

    // operations in L1 to L3 and the command register
    input wire             l1_valid,
    input wire [FCP_W-1:0] l1_op,
    input wire             l2_valid,
    input wire [FCP_W-1:0] l2_op,
    input wire             l3_valid,
    input wire [FCP_W-1:0] l3_op,
    input wire             cmd_valid,

    // owner state
    input wire [      OWNERS-1:0] own_held_due,
    input wire [      OWNERS-1:0] own_replay,
    input wire [OWNERS*SET_W-1:0] own_set,
    input wire [NODE_COUNT_W-1:0] free_nodes,
    input wire [MISS_COUNT_W-1:0] free_misses,
    input wire [PARK_COUNT_W-1:0] free_parks,

    // head of the response queue
    input wire [EL_FTQ_TAG_W-1:0] rsp_tag,
    input wire [EL_FTQ_KIND_W-1:0] rsp_kind,
    output wire [SET_W-1:0] rsp_set,

    // issue support
    output wire               lookup_room,
    output wire               node_room,
    output wire               park_room,
    output wire               replay_valid,
    output wire [OWNER_W-1:0] replay_owner,
    output wire [  SET_W-1:0] replay_set,
    output wire               retry_valid,
    output wire [OWNER_W-1:0] retry_owner,
    output wire [  SET_W-1:0] retry_set,
    output wire [        2:0] ops_in_flight
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer MISS_ROOM_W = (MISS_COUNT_W > 3) ? MISS_COUNT_W : 3;
  localparam integer NODE_ROOM_W = (NODE_COUNT_W > 3) ? NODE_COUNT_W : 3;
  localparam integer PARK_ROOM_W = (PARK_COUNT_W > 3) ? PARK_COUNT_W : 3;

  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;

  localparam integer FCP_OWNER_LSB = EL_FCP_OWNER_LSB + SET_SHIFT + WAY_SHIFT;
  localparam integer FCP_PORTOP_LSB = EL_FCP_PORTOP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;

  // only the kind, owner and port operation of each stage are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FCP_W-1:0] unused_ops = l1_op ^ l2_op ^ l3_op;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EL_FCO_W-1:0] l1_kind = l1_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_FCO_W-1:0] l3_kind = l3_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [OWNER_W-1:0] l2_owner = l2_op[FCP_OWNER_LSB+:OWNER_W];
  wire [OWNER_W-1:0] l3_owner = l3_op[FCP_OWNER_LSB+:OWNER_W];
  wire [EL_FCOP_W-1:0] l2_portop = l2_op[FCP_PORTOP_LSB+:EL_FCOP_W];

  // ==========================================================================
  // Credits
  // ==========================================================================
  wire l1_lookup = l1_valid && (l1_kind == EL_FCO_LOOKUP);
  wire l2_lookup = l2_valid && (l2_kind == EL_FCO_LOOKUP);
  wire l3_lookup = l3_valid && (l3_kind == EL_FCO_LOOKUP);
  wire l1_pusher = l1_valid && ((l1_kind == EL_FCO_LOOKUP) || (l1_kind == EL_FCO_TIMER));
  wire l2_pusher = l2_valid && ((l2_kind == EL_FCO_LOOKUP) || (l2_kind == EL_FCO_TIMER));
  wire l3_pusher = l3_valid && ((l3_kind == EL_FCO_LOOKUP) || (l3_kind == EL_FCO_TIMER));
  wire l1_park = l1_valid && (l1_kind == EL_FCO_PORT) &&
      (l1_op[FCP_PORTOP_LSB+:EL_FCOP_W] == EL_FCOP_PARK);
  wire l2_park = l2_valid && (l2_kind == EL_FCO_PORT) && (l2_portop == EL_FCOP_PARK);
  wire l3_park = l3_valid && (l3_kind == EL_FCO_PORT) &&
      (l3_op[FCP_PORTOP_LSB+:EL_FCOP_W] == EL_FCOP_PARK);

  // lookups and parks that left L3 in the last cycle, not yet in the counts
  reg l4_lookup;
  reg l4_park;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l4_lookup <= 1'b0;
      l4_park   <= 1'b0;
    end else begin
      l4_lookup <= l3_lookup;
      l4_park   <= l3_park;
    end
  end

  // Operations in L2 to L4 are counted from registers, and the one in L1
  // only picks between two compares, so the issue pick waits for no adder.
  wire [2:0] lookups_later = {2'd0, l2_lookup} + {2'd0, l3_lookup} + {2'd0, l4_lookup};
  wire [2:0] pushers_later = {2'd0, l2_pusher} + {2'd0, l3_pusher};
  wire [2:0] parks_later = {2'd0, l2_park} + {2'd0, l3_park} + {2'd0, l4_park};

  // one lookup beyond those in flight must still find a free entry and node
  wire [MISS_ROOM_W-1:0] misses_wide = free_misses;
  wire [MISS_ROOM_W-1:0] lookups_later_wide = {{(MISS_ROOM_W - 3) {1'b0}}, lookups_later};
  wire lookup_room_l1 = misses_wide > (lookups_later_wide + 1'b1);
  wire lookup_room_no_l1 = misses_wide > lookups_later_wide;
  wire [NODE_ROOM_W-1:0] nodes_wide = free_nodes;
  wire [NODE_ROOM_W-1:0] pushers_later_wide = {{(NODE_ROOM_W - 3) {1'b0}}, pushers_later};
  wire node_room_l1 = nodes_wide > (pushers_later_wide + 1'b1);
  wire node_room_no_l1 = nodes_wide > pushers_later_wide;
  wire [PARK_ROOM_W-1:0] parks_wide = free_parks;
  wire [PARK_ROOM_W-1:0] parks_later_wide = {{(PARK_ROOM_W - 3) {1'b0}}, parks_later};
  wire park_room_l1 = parks_wide > (parks_later_wide + 1'b1);
  wire park_room_no_l1 = parks_wide > parks_later_wide;

  assign lookup_room = l1_lookup ? lookup_room_l1 : lookup_room_no_l1;
  assign node_room   = l1_pusher ? node_room_l1 : node_room_no_l1;
  assign park_room   = l1_park ? park_room_l1 : park_room_no_l1;

  // one replay or retry per owner in flight
  wire [OWNERS-1:0] owner_in_flight;
  genvar flight_index;
  generate
    for (flight_index = 0; flight_index < OWNERS; flight_index = flight_index + 1) begin : g_flight
      assign owner_in_flight[flight_index] =
          (l1_valid && ((l1_kind == EL_FCO_REPLAY) || (l1_kind == EL_FCO_RETRY)) &&
           (l1_op[FCP_OWNER_LSB+:OWNER_W] == flight_index)) ||
          (l2_valid && ((l2_kind == EL_FCO_REPLAY) || (l2_kind == EL_FCO_RETRY)) &&
           (l2_owner == flight_index)) ||
          (l3_valid && ((l3_kind == EL_FCO_REPLAY) || (l3_kind == EL_FCO_RETRY)) &&
           (l3_owner == flight_index));
    end
  endgenerate

  wire [OWNERS-1:0] replay_ready = own_replay & ~owner_in_flight;
  wire [OWNERS-1:0] retry_ready = own_held_due & ~owner_in_flight;

  reg [OWNER_W-1:0] replay_pick;
  reg [OWNER_W-1:0] retry_pick;
  integer pick_index;
  always @* begin
    replay_pick = {OWNER_W{1'b0}};
    retry_pick  = {OWNER_W{1'b0}};
    for (pick_index = OWNERS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (replay_ready[pick_index]) replay_pick = pick_index[OWNER_W-1:0];
      if (retry_ready[pick_index]) retry_pick = pick_index[OWNER_W-1:0];
    end
  end

  assign replay_valid = |replay_ready;
  assign replay_owner = replay_pick;
  assign replay_set = own_set[replay_pick*SET_W+:SET_W];
  assign retry_valid = |retry_ready;
  assign retry_owner = retry_pick;
  assign retry_set = own_set[retry_pick*SET_W+:SET_W];

  assign rsp_set = (rsp_kind == EL_FTQ_LOOKUP) ?
      own_set[rsp_tag[OWNER_W-1:0]*SET_W+:SET_W] :
      (rsp_kind == EL_FTQ_DELETE) ? rsp_tag[FLOW_W-1:WAY_W] : {SET_W{1'b0}};

  assign ops_in_flight = {2'd0, l1_valid} + {2'd0, l2_valid} + {2'd0, l3_valid} + {2'd0, cmd_valid};

endmodule
