// ============================================================================
// el_tcp_park.v : parked flows and their side lane
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_park (
    input wire clk,
    input wire rst_n,

    // lookup for the classify stage
    input  wire [  EL_FLOW_W-1:0] look_flow,
    input  wire                   look_load,
    input  wire [  EL_FLOW_W-1:0] look_next_flow,
    output reg  [            1:0] look_state,
    output reg  [EL_TCP_PARK_W:0] free_count,
    output reg                    look_tail_valid,
    output reg  [EL_PKT_ID_W-1:0] look_tail_pkt,
    output reg  [   EL_OFF_W-1:0] look_tail_poff,
    output reg  [   EL_OFF_W-1:0] look_tail_ds,
    output reg  [           31:0] look_tail_dend,
    output reg  [           31:0] look_tail_fe,
    output reg                    look_tail_fin,

    // updates from the dispatch stage
    input wire                   update_valid,
    input wire [  EL_FLOW_W-1:0] update_flow,
    input wire                   update_alloc,
    input wire                   update_tail_set,
    input wire                   update_tail_clear,
    input wire                   update_drain,
    input wire                   update_wait,
    input wire [EL_PKT_ID_W-1:0] update_pkt,
    input wire [   EL_OFF_W-1:0] update_poff,
    input wire [   EL_OFF_W-1:0] update_ds,
    input wire [           31:0] update_dend,
    input wire [           31:0] update_fe,
    input wire                   update_fin,

    // side lane entry
    input  wire                   push_valid,
    input  wire [  EL_FLOW_W-1:0] push_flow,
    input  wire [   EL_PKT_W-1:0] push_pkt,
    input  wire [   EL_LKS_W-1:0] push_status,
    input  wire                   push_waited,
    output wire                   push_room,
    output wire [EL_TCP_SIDE_W:0] lane_count,

    // side lane exit
    output wire                 side_valid,
    input  wire                 side_take,
    output wire [EL_FLOW_W-1:0] side_flow,
    output wire [ EL_PKT_W-1:0] side_pkt,
    output wire [ EL_LKS_W-1:0] side_status,
    output wire                 side_waited,

    // flows in the pipeline, and those of packet, timer and side-lane records
    input wire [            2:0] busy_valid,
    input wire [3*EL_FLOW_W-1:0] busy_flow,
    input wire [            2:0] lane_valid,

    // flow of the record on offer from el_fcache
    input  wire [EL_FLOW_W-1:0] offer_flow,
    output reg                  offer_parked,

    // verdict phase count
    input wire [EL_TCP_TICKET_W-1:0] ticket,

    // end of park
    output wire                 unpark_valid,
    input  wire                 unpark_ready,
    output wire [EL_FLOW_W-1:0] unpark_flow,

    // entries, entries that may divert records, and status
    output wire [EL_TCP_PARKS*EL_FLOW_W-1:0] entry_flow,
    output wire [          EL_TCP_PARKS-1:0] pin_valid,
    output reg  [           EL_TCP_PARK_W:0] divert_count,
    output wire                              empty
);

  // ==========================================================================
  // Park table
  // ==========================================================================
  reg     [   EL_TCP_PARKS-1:0] park_valid;
  reg     [   EL_TCP_PARKS-1:0] park_parked;
  reg     [   EL_TCP_PARKS-1:0] park_tail;
  reg     [      EL_FLOW_W-1:0] park_flow      [0:EL_TCP_PARKS-1];
  reg     [   EL_TCP_PARKS-1:0] park_wait;
  reg     [EL_TCP_TICKET_W-1:0] park_ticket    [0:EL_TCP_PARKS-1];

  // ==========================================================================
  // Side lane (kept compact, oldest first)
  // ==========================================================================
  reg     [    EL_TCP_SIDE-1:0] side_used;
  reg     [      EL_FLOW_W-1:0] side_flows     [ 0:EL_TCP_SIDE-1];
  reg     [       EL_PKT_W-1:0] side_pkts      [ 0:EL_TCP_SIDE-1];
  reg     [       EL_LKS_W-1:0] side_states    [ 0:EL_TCP_SIDE-1];
  reg     [    EL_TCP_SIDE-1:0] side_wait_done;
  reg     [    EL_TCP_SIDE_W:0] side_count;

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // The entry of the classify stage's flow is found a cycle ahead, against
  // the table as the next edge leaves it, so that the flow compare stays off
  // the path from the classify stage into the new view.
  reg     [   EL_TCP_PARKS-1:0] look_match;
  wire    [  EL_TCP_TAIL_W-1:0] look_tail;
  integer                       look_index;
  always @* begin
    look_state      = EL_TCP_PARK_NONE;
    look_tail_valid = 1'b0;
    for (look_index = 0; look_index < EL_TCP_PARKS; look_index = look_index + 1) begin
      if (look_match[look_index]) begin
        look_state      = park_parked[look_index] ? EL_TCP_PARK_PARKED :
            park_wait[look_index] ? EL_TCP_PARK_WAITING : EL_TCP_PARK_DRAINING;
        look_tail_valid = park_tail[look_index];
      end
    end
    {look_tail_fin, look_tail_fe, look_tail_dend, look_tail_ds, look_tail_poff, look_tail_pkt} =
        look_tail_valid ? look_tail : {EL_TCP_TAIL_W{1'b0}};
  end

  // Free entries
  integer free_index;
  always @* begin
    free_count = {(EL_TCP_PARK_W + 1) {1'b0}};
    for (free_index = 0; free_index < EL_TCP_PARKS; free_index = free_index + 1) begin
      free_count = free_count + {{EL_TCP_PARK_W{1'b0}}, !park_valid[free_index]};
    end
  end

  // ==========================================================================
  // Busy flows
  // ==========================================================================
  function automatic flow_busy;
    input [EL_FLOW_W-1:0] flow;
    input [2:0] valid;
    input [3*EL_FLOW_W-1:0] flows;
    begin
      flow_busy = (valid[0] && flows[0+:EL_FLOW_W] == flow) ||
          (valid[1] && flows[EL_FLOW_W+:EL_FLOW_W] == flow) ||
          (valid[2] && flows[2*EL_FLOW_W+:EL_FLOW_W] == flow);
    end
  endfunction

  // Park state of a side entry
  // A record that has waited for verdicts was pushed back behind later
  // records of its flow, so it goes first, and the others of the flow wait
  // for it.
  reg [EL_TCP_SIDE-1:0] side_draining;
  reg [EL_TCP_SIDE-1:0] side_behind;
  reg [EL_TCP_SIDE-1:0] side_eligible;
  integer side_index;
  integer side_park;
  integer side_other;
  always @* begin
    for (side_index = 0; side_index < EL_TCP_SIDE; side_index = side_index + 1) begin
      side_draining[side_index] = 1'b0;
      side_behind[side_index]   = 1'b0;
      for (side_park = 0; side_park < EL_TCP_PARKS; side_park = side_park + 1) begin
        if (park_valid[side_park] && !park_parked[side_park] && !park_wait[side_park] &&
            park_flow[side_park] == side_flows[side_index]) begin
          side_draining[side_index] = 1'b1;
        end
      end
      for (side_other = 0; side_other < EL_TCP_SIDE; side_other = side_other + 1) begin
        if ((side_other != side_index) && side_used[side_other] && side_wait_done[side_other] &&
            !side_wait_done[side_index] && side_flows[side_other] == side_flows[side_index]) begin
          side_behind[side_index] = 1'b1;
        end
      end
      side_eligible[side_index] = side_used[side_index] && side_draining[side_index] &&
          !side_behind[side_index] && !flow_busy(side_flows[side_index], busy_valid, busy_flow);
    end
  end

  reg     [EL_TCP_SIDE_W-1:0] side_pick;
  reg                         side_found;
  integer                     pick_index;
  always @* begin
    side_pick  = {EL_TCP_SIDE_W{1'b0}};
    side_found = 1'b0;
    for (pick_index = EL_TCP_SIDE - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (side_eligible[pick_index]) begin
        side_pick  = pick_index[EL_TCP_SIDE_W-1:0];
        side_found = 1'b1;
      end
    end
  end

  assign side_valid  = side_found;
  assign side_flow   = side_flows[side_pick];
  assign side_pkt    = side_pkts[side_pick];
  assign side_status = side_states[side_pick];
  assign side_waited = side_wait_done[side_pick];
  assign push_room   = (side_count != EL_TCP_SIDE[EL_TCP_SIDE_W:0]);
  assign lane_count  = side_count;

  // ==========================================================================
  // End of park
  // ==========================================================================
  reg [EL_TCP_PARKS-1:0] park_done;
  integer done_index;
  integer done_side;
  always @* begin
    for (done_index = 0; done_index < EL_TCP_PARKS; done_index = done_index + 1) begin
      park_done[done_index] = park_valid[done_index] && !park_parked[done_index] &&
          !park_wait[done_index] &&
          !flow_busy(park_flow[done_index], busy_valid, busy_flow) &&
          !(update_valid && update_flow == park_flow[done_index]);
      for (done_side = 0; done_side < EL_TCP_SIDE; done_side = done_side + 1) begin
        if (side_used[done_side] && side_flows[done_side] == park_flow[done_index]) begin
          park_done[done_index] = 1'b0;
        end
      end
      if (push_valid && push_flow == park_flow[done_index]) begin
        park_done[done_index] = 1'b0;
      end
    end
  end

  reg [EL_TCP_PARK_W-1:0] done_pick;
  integer done_scan;
  always @* begin
    done_pick = {EL_TCP_PARK_W{1'b0}};
    for (done_scan = EL_TCP_PARKS - 1; done_scan >= 0; done_scan = done_scan - 1) begin
      if (park_done[done_scan]) begin
        done_pick = done_scan[EL_TCP_PARK_W-1:0];
      end
    end
  end

  assign unpark_valid = |park_done;
  assign unpark_flow  = park_flow[done_pick];
  wire park_release = unpark_valid && unpark_ready;

  // ==========================================================================
  // Park table update
  // ==========================================================================
  reg [EL_TCP_PARKS-1:0] update_hit;
  reg [EL_TCP_PARK_W-1:0] update_index;
  reg [EL_TCP_PARK_W-1:0] alloc_index;
  integer update_scan;
  always @* begin
    update_index = {EL_TCP_PARK_W{1'b0}};
    alloc_index  = {EL_TCP_PARK_W{1'b0}};
    for (update_scan = EL_TCP_PARKS - 1; update_scan >= 0; update_scan = update_scan - 1) begin
      update_hit[update_scan] = park_valid[update_scan] && park_flow[update_scan] == update_flow;
      if (update_hit[update_scan]) begin
        update_index = update_scan[EL_TCP_PARK_W-1:0];
      end
      if (!park_valid[update_scan]) begin
        alloc_index = update_scan[EL_TCP_PARK_W-1:0];
      end
    end
  end

  wire update_exists = |update_hit;
  wire [EL_TCP_PARK_W-1:0] update_target = update_exists ? update_index : alloc_index;
  wire update_any = update_valid && (update_alloc || update_tail_set || update_tail_clear ||
      update_drain || update_wait) && (update_exists || update_alloc || update_wait);

  // Next state of the table
  reg [EL_TCP_PARKS-1:0] park_write;
  reg [EL_TCP_PARKS-1:0] valid_next;
  reg [EL_TCP_PARKS-1:0] parked_next;
  reg [EL_TCP_PARKS-1:0] tail_next;
  reg [EL_TCP_PARKS-1:0] wait_next;
  reg [EL_TCP_PARKS-1:0] wait_over;
  reg [EL_TCP_PARKS-1:0] match_load;
  reg [EL_TCP_PARKS-1:0] match_keep;
  reg [EL_FLOW_W-1:0] flow_next;
  integer next_index;
  always @* begin
    valid_next  = park_valid;
    parked_next = park_parked;
    tail_next   = park_tail;
    wait_next   = park_wait;
    for (next_index = 0; next_index < EL_TCP_PARKS; next_index = next_index + 1) begin : next_entry
      reg [EL_TCP_TICKET_W-1:0] ticket_distance;
      park_write[next_index] = update_any && (update_target == next_index[EL_TCP_PARK_W-1:0]);
      ticket_distance = ticket - park_ticket[next_index];
      wait_over[next_index] = park_wait[next_index] && (ticket_distance >= EL_TCP_TICKET_WAIT);
      if (wait_over[next_index]) begin
        wait_next[next_index] = 1'b0;
      end
      if (park_release && (done_pick == next_index[EL_TCP_PARK_W-1:0])) begin
        valid_next[next_index] = 1'b0;
      end
      if (park_write[next_index]) begin
        valid_next[next_index] = 1'b1;
        if (update_alloc) begin
          parked_next[next_index] = 1'b1;
          tail_next[next_index]   = 1'b0;
        end
        if (update_tail_clear) begin
          tail_next[next_index] = 1'b0;
        end
        if (update_tail_set) begin
          tail_next[next_index] = 1'b1;
        end
        if (update_drain) begin
          parked_next[next_index] = 1'b0;
          tail_next[next_index]   = 1'b0;
        end
        if (update_wait) begin
          parked_next[next_index] = 1'b0;
          wait_next[next_index]   = 1'b1;
        end
      end
      flow_next = park_write[next_index] ? update_flow : park_flow[next_index];
      match_load[next_index] = valid_next[next_index] && (flow_next == look_next_flow);
      match_keep[next_index] = valid_next[next_index] && (flow_next == look_flow);
    end
  end

  wire [EL_TCP_PARKS-1:0] look_match_next = look_load ? match_load : match_keep;

  // Table control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid  <= {EL_TCP_PARKS{1'b0}};
      park_parked <= {EL_TCP_PARKS{1'b0}};
      park_tail   <= {EL_TCP_PARKS{1'b0}};
      park_wait   <= {EL_TCP_PARKS{1'b0}};
      look_match  <= {EL_TCP_PARKS{1'b0}};
    end else begin
      park_valid  <= valid_next;
      park_parked <= parked_next;
      park_tail   <= tail_next;
      park_wait   <= wait_next;
      look_match  <= look_match_next;
    end
  end

  // Table data
  // The ticket is the phase count in the cycle in which the waiting record
  // is dispatched, so every frame sent ahead of it counts in that phase or
  // an earlier one.
  always @(posedge clk) begin
    if (update_any) begin
      park_flow[update_target] <= update_flow;
    end
    if (update_any && update_wait) begin
      park_ticket[update_target] <= ticket;
    end
  end

  // ==========================================================================
  // Tails
  // ==========================================================================
  // The tails sit in a RAM read every cycle at the entry that the lookup
  // registers, so the data arrives with the match. A tail written at the
  // same edge is taken from the bypass register, because the read returns
  // the old word.
  reg [EL_TCP_PARK_W-1:0] tail_read_index;
  integer tail_scan;
  always @* begin
    tail_read_index = {EL_TCP_PARK_W{1'b0}};
    for (tail_scan = 0; tail_scan < EL_TCP_PARKS; tail_scan = tail_scan + 1) begin
      if (look_match_next[tail_scan]) begin
        tail_read_index = tail_scan[EL_TCP_PARK_W-1:0];
      end
    end
  end

  wire tail_write = update_any && update_tail_set;
  wire [EL_TCP_TAIL_W-1:0] tail_write_data = {
    update_fin, update_fe, update_dend, update_ds, update_poff, update_pkt
  };
  wire [EL_TCP_TAIL_W-1:0] tail_read_data;
  reg tail_bypass;
  reg [EL_TCP_TAIL_W-1:0] tail_bypass_data;

  el_ram_1r1w #(
      .WIDTH(EL_TCP_TAIL_W),
      .DEPTH(EL_TCP_PARKS)
  ) u_tail_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(tail_read_index),
      .rdata(tail_read_data),
      .we   (tail_write),
      .waddr(update_target),
      .wdata(tail_write_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_bypass <= 1'b0;
    end else begin
      tail_bypass <= tail_write && (update_target == tail_read_index);
    end
  end

  always @(posedge clk) begin
    if (tail_write) begin
      tail_bypass_data <= tail_write_data;
    end
  end

  assign look_tail = tail_bypass ? tail_bypass_data : tail_read_data;

  // ==========================================================================
  // Side lane update
  // ==========================================================================
  wire                      side_pop = side_take && side_found;
  wire    [EL_TCP_SIDE_W:0] side_push_slot = side_count - {{EL_TCP_SIDE_W{1'b0}}, side_pop};

  reg     [EL_TCP_SIDE-1:0] side_used_next;
  integer                   shift_index;
  always @* begin
    side_used_next = side_used;
    if (side_pop) begin
      for (shift_index = 0; shift_index < EL_TCP_SIDE - 1; shift_index = shift_index + 1) begin
        if (shift_index >= side_pick) begin
          side_used_next[shift_index] = side_used[shift_index+1];
        end
      end
      side_used_next[EL_TCP_SIDE-1] = 1'b0;
    end
    if (push_valid && push_room) begin
      side_used_next[side_push_slot[EL_TCP_SIDE_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_used  <= {EL_TCP_SIDE{1'b0}};
      side_count <= {(EL_TCP_SIDE_W + 1) {1'b0}};
    end else begin
      side_used  <= side_used_next;
      side_count <= side_push_slot + {{EL_TCP_SIDE_W{1'b0}}, push_valid && push_room};
    end
  end

  integer move_index;
  always @(posedge clk) begin
    if (side_pop) begin
      for (move_index = 0; move_index < EL_TCP_SIDE - 1; move_index = move_index + 1) begin
        if (move_index >= side_pick) begin
          side_flows[move_index]  <= side_flows[move_index+1];
          side_pkts[move_index]   <= side_pkts[move_index+1];
          side_states[move_index] <= side_states[move_index+1];
        end
      end
    end
    if (push_valid && push_room) begin
      side_flows[side_push_slot[EL_TCP_SIDE_W-1:0]]  <= push_flow;
      side_pkts[side_push_slot[EL_TCP_SIDE_W-1:0]]   <= push_pkt;
      side_states[side_push_slot[EL_TCP_SIDE_W-1:0]] <= push_status;
    end
  end

  // The waited bit is control state, so it is shifted in a reset process of
  // its own
  reg [EL_TCP_SIDE-1:0] wait_done_next;
  integer wait_index;
  always @* begin
    wait_done_next = side_wait_done;
    if (side_pop) begin
      for (wait_index = 0; wait_index < EL_TCP_SIDE - 1; wait_index = wait_index + 1) begin
        if (wait_index >= side_pick) begin
          wait_done_next[wait_index] = side_wait_done[wait_index+1];
        end
      end
      wait_done_next[EL_TCP_SIDE-1] = 1'b0;
    end
    if (push_valid && push_room) begin
      wait_done_next[side_push_slot[EL_TCP_SIDE_W-1:0]] = push_waited;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_wait_done <= {EL_TCP_SIDE{1'b0}};
    end else begin
      side_wait_done <= wait_done_next;
    end
  end

  // ==========================================================================
  // Diverting entries
  // ==========================================================================
  // An entry diverts records while packet, timer or side-lane records of its
  // flow are in the stages or the lane. Only such entries keep their flow's
  // view pinned in the history, and the admission rule bounds their count, so
  // the lane and the history stay sized for two parks.
  reg [EL_TCP_PARKS-1:0] divert_open;
  integer divert_index;
  integer divert_side;
  always @* begin
    divert_count = {(EL_TCP_PARK_W + 1) {1'b0}};
    for (divert_index = 0; divert_index < EL_TCP_PARKS; divert_index = divert_index + 1) begin
      divert_open[divert_index] = park_valid[divert_index] &&
          flow_busy(park_flow[divert_index], lane_valid, busy_flow);
      for (divert_side = 0; divert_side < EL_TCP_SIDE; divert_side = divert_side + 1) begin
        if (park_valid[divert_index] && side_used[divert_side] &&
            side_flows[divert_side] == park_flow[divert_index]) begin
          divert_open[divert_index] = 1'b1;
        end
      end
      divert_count = divert_count + {{EL_TCP_PARK_W{1'b0}}, divert_open[divert_index]};
    end
  end

  // Record on offer of a flow with an entry
  integer offer_index;
  always @* begin
    offer_parked = 1'b0;
    for (offer_index = 0; offer_index < EL_TCP_PARKS; offer_index = offer_index + 1) begin
      if (park_valid[offer_index] && park_flow[offer_index] == offer_flow) begin
        offer_parked = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entries and status
  // ==========================================================================
  genvar pin_index;
  generate
    for (pin_index = 0; pin_index < EL_TCP_PARKS; pin_index = pin_index + 1) begin : g_pin
      assign entry_flow[pin_index*EL_FLOW_W+:EL_FLOW_W] = park_flow[pin_index];
      assign pin_valid[pin_index] = divert_open[pin_index];
    end
  endgenerate

  assign empty = (park_valid == {EL_TCP_PARKS{1'b0}}) && (side_count == {(EL_TCP_SIDE_W + 1) {1'b0}});

endmodule
