// ============================================================================
// el_fcache_credit.v : issue credits and replay and retry picks
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_credit (
    input wire clk,
    input wire rst_n,

    // operations in L1 to L3 and the command register
    input wire                l1_valid,
    input wire [EL_FCP_W-1:0] l1_op,
    input wire                l2_valid,
    input wire [EL_FCP_W-1:0] l2_op,
    input wire                l3_valid,
    input wire [EL_FCP_W-1:0] l3_op,
    input wire                cmd_valid,

    // owner state
    input wire [               EL_FC_OWNERS-1:0] own_held_due,
    input wire [               EL_FC_OWNERS-1:0] own_replay,
    input wire [EL_FC_OWNERS*EL_CACHE_SET_W-1:0] own_set,
    input wire [                            7:0] free_nodes,
    input wire [                            5:0] free_misses,
    input wire [         EL_FC_PARK_COUNT_W-1:0] free_parks,

    // head of the response queue
    input  wire [  EL_FTQ_TAG_W-1:0] rsp_tag,
    input  wire [ EL_FTQ_KIND_W-1:0] rsp_kind,
    output wire [EL_CACHE_SET_W-1:0] rsp_set,

    // issue support
    output wire                      lookup_room,
    output wire                      node_room,
    output wire                      park_room,
    output wire                      replay_valid,
    output wire [ EL_FC_OWNER_W-1:0] replay_owner,
    output wire [EL_CACHE_SET_W-1:0] replay_set,
    output wire                      retry_valid,
    output wire [ EL_FC_OWNER_W-1:0] retry_owner,
    output wire [EL_CACHE_SET_W-1:0] retry_set,
    output wire [               2:0] ops_in_flight
);

  // only the kind, owner and port operation of each stage are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_FCP_W-1:0] unused_ops = l1_op ^ l2_op ^ l3_op;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EL_FCO_W-1:0] l1_kind = l1_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_FCO_W-1:0] l2_kind = l2_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_FCO_W-1:0] l3_kind = l3_op[EL_FCP_KIND_LSB+:EL_FCO_W];
  wire [EL_FC_OWNER_W-1:0] l2_owner = l2_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W];
  wire [EL_FC_OWNER_W-1:0] l3_owner = l3_op[EL_FCP_OWNER_LSB+:EL_FC_OWNER_W];
  wire [EL_FCOP_W-1:0] l2_portop = l2_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W];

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
      (l1_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W] == EL_FCOP_PARK);
  wire l2_park = l2_valid && (l2_kind == EL_FCO_PORT) && (l2_portop == EL_FCOP_PARK);
  wire l3_park = l3_valid && (l3_kind == EL_FCO_PORT) &&
      (l3_op[EL_FCP_PORTOP_LSB+:EL_FCOP_W] == EL_FCOP_PARK);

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
  wire lookup_room_l1 = free_misses > ({3'd0, lookups_later} + 6'd1);
  wire lookup_room_no_l1 = free_misses > {3'd0, lookups_later};
  wire node_room_l1 = free_nodes > ({5'd0, pushers_later} + 8'd1);
  wire node_room_no_l1 = free_nodes > {5'd0, pushers_later};
  wire [EL_FC_PARK_COUNT_W-1:0] parks_later_wide = {{(EL_FC_PARK_COUNT_W - 3) {1'b0}}, parks_later};
  wire park_room_l1 = free_parks > (parks_later_wide + 1'b1);
  wire park_room_no_l1 = free_parks > parks_later_wide;

  assign lookup_room = l1_lookup ? lookup_room_l1 : lookup_room_no_l1;
  assign node_room   = l1_pusher ? node_room_l1 : node_room_no_l1;
  assign park_room   = l1_park ? park_room_l1 : park_room_no_l1;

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

endmodule
