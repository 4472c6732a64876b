// ============================================================================
// el_rsm_disp.v : command window, engine dispatch and stale slots
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"
// Only the record aux bits shared with el_tcp are used
/* verilator lint_off UNUSEDPARAM */
`include "el_tcp_defs.vh"
/* verilator lint_on UNUSEDPARAM */

module el_rsm_disp #(
    parameter integer ENGINES  = EL_RSM_ENGINES,
    parameter integer WINDOW   = EL_RSM_WINDOW,
    parameter integer WINDOW_W = EL_RSM_WINDOW_W
) (
    input wire clk,
    input wire rst_n,

    input wire store_ready,

    // commands from el_tcp
    input  wire                 tcp_valid,
    output wire                 tcp_ready,
    input  wire [EL_RSOP_W-1:0] tcp_op,
    input  wire [ EL_PKT_W-1:0] tcp_pkt,
    input  wire [EL_FLOW_W-1:0] tcp_flow,
    input  wire [EL_SLOT_W-1:0] tcp_slot,
    input  wire [         31:0] tcp_seq,

    // command to one engine
    output wire [  ENGINES-1:0] eng_valid,
    input  wire [  ENGINES-1:0] eng_ready,
    input  wire [  ENGINES-1:0] eng_idle,
    output wire [EL_RSOP_W-1:0] eng_op,
    output wire [ EL_PKT_W-1:0] eng_pkt,
    output wire [EL_FLOW_W-1:0] eng_flow,
    output wire [EL_SLOT_W-1:0] eng_slot,
    output wire [         31:0] eng_seq,
    output wire                 eng_stale,

    // stale slots of the engines' commands
    input  wire [ENGINES-1:0] stale_add,
    input  wire [ENGINES-1:0] stale_remove,
    output reg  [ENGINES-1:0] stale_mine,
    output wire               stale_full,

    // a hold or compare waits for engine 0
    output wire hold_waiting,

    output wire idle
);

  localparam integer INDEX_W = WINDOW_W - 1;
  localparam [WINDOW_W-1:0] WINDOW_FULL = WINDOW[WINDOW_W-1:0];

  // ==========================================================================
  // Window
  // ==========================================================================
  // Entries stay packed from index 0, the oldest. A started entry leaves,
  // the ones behind it move down, and a new command joins at the end.
  reg [WINDOW-1:0] win_valid;
  reg [WINDOW_W-1:0] win_count;
  reg [EL_RSOP_W-1:0] win_op[0:WINDOW-1];
  reg [EL_PKT_W-1:0] win_pkt[0:WINDOW-1];
  reg [EL_FLOW_W-1:0] win_flow[0:WINDOW-1];
  reg [EL_SLOT_W-1:0] win_slot[0:WINDOW-1];
  reg [31:0] win_seq[0:WINDOW-1];

  wire tcp_fire = tcp_valid && tcp_ready;
  assign tcp_ready = store_ready && (win_count != WINDOW_FULL);

  // ==========================================================================
  // Engine slots
  // ==========================================================================
  reg [EL_SLOT_W-1:0] engine_slot[0:ENGINES-1];

  // ==========================================================================
  // Start pick
  // ==========================================================================
  // An entry may start when no earlier entry and no busy engine has its
  // slot, so the commands of a slot run in arrival order, one at a time. A
  // hold or a compare needs engine 0; another command takes the lowest free
  // engine above 0, or engine 0 when none is free.
  reg [WINDOW-1:0] win_free;
  reg [WINDOW-1:0] win_full_only;
  reg [WINDOW-1:0] win_go;
  reg start_any;
  reg [INDEX_W-1:0] start_index;
  integer entry;
  integer earlier;
  integer engine;

  wire [ENGINES-1:0] release_ready = eng_ready & ~{{(ENGINES - 1) {1'b0}}, 1'b1};

  always @* begin
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin
      win_free[entry] = win_valid[entry];
      for (earlier = 0; earlier < entry; earlier = earlier + 1) begin
        if (win_valid[earlier] && (win_slot[earlier] == win_slot[entry])) win_free[entry] = 1'b0;
      end
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        if (!eng_idle[engine] && (engine_slot[engine] == win_slot[entry])) win_free[entry] = 1'b0;
      end
      win_full_only[entry] = (win_op[entry] == EL_RSOP_HOLD) ||
          ((win_op[entry] == EL_RSOP_RELEASE) && win_pkt[entry][EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE]);
      win_go[entry] = win_free[entry] && (win_full_only[entry] ? eng_ready[0] : (|eng_ready));
    end
    start_any   = 1'b0;
    start_index = {INDEX_W{1'b0}};
    for (entry = WINDOW - 1; entry >= 0; entry = entry - 1) begin
      if (win_go[entry]) begin
        start_any   = 1'b1;
        start_index = entry[INDEX_W-1:0];
      end
    end
  end

  reg [ENGINES-1:0] start_engine;
  integer pick;
  always @* begin
    start_engine = {ENGINES{1'b0}};
    if (start_any) begin
      if (win_full_only[start_index] || !(|release_ready)) begin
        start_engine[0] = 1'b1;
      end else begin
        for (pick = ENGINES - 1; pick >= 1; pick = pick - 1) begin
          if (release_ready[pick]) begin
            start_engine = {ENGINES{1'b0}};
            start_engine[pick] = 1'b1;
          end
        end
      end
    end
  end

  wire start_fire = |(start_engine & eng_ready);

  assign eng_valid = start_engine;
  assign eng_op    = win_op[start_index];
  assign eng_pkt   = win_pkt[start_index];
  assign eng_flow  = win_flow[start_index];
  assign eng_slot  = win_slot[start_index];
  assign eng_seq   = win_seq[start_index];

  // ==========================================================================
  // Window update
  // ==========================================================================
  wire [WINDOW_W-1:0] join_count = win_count - {{(WINDOW_W - 1) {1'b0}}, start_fire};
  wire [INDEX_W-1:0] join_index = join_count[INDEX_W-1:0];
  // a command joins only below the full count
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_join = join_count[WINDOW_W-1];
  /* verilator lint_on UNUSEDSIGNAL */
  integer move;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= {WINDOW{1'b0}};
      win_count <= {WINDOW_W{1'b0}};
    end else begin
      for (move = 0; move < WINDOW; move = move + 1) begin
        if (start_fire && (move >= start_index)) begin
          win_valid[move] <= (move + 1 < WINDOW) ? win_valid[(move+1)%WINDOW] : 1'b0;
        end
      end
      if (tcp_fire) win_valid[join_index] <= 1'b1;
      win_count <= win_count + {{(WINDOW_W - 1) {1'b0}}, tcp_fire} -
          {{(WINDOW_W - 1) {1'b0}}, start_fire};
    end
  end

  always @(posedge clk) begin
    for (move = 0; move < WINDOW; move = move + 1) begin
      if (start_fire && (move >= start_index) && (move + 1 < WINDOW)) begin
        win_op[move]   <= win_op[(move+1)%WINDOW];
        win_pkt[move]  <= win_pkt[(move+1)%WINDOW];
        win_flow[move] <= win_flow[(move+1)%WINDOW];
        win_slot[move] <= win_slot[(move+1)%WINDOW];
        win_seq[move]  <= win_seq[(move+1)%WINDOW];
      end
    end
    if (tcp_fire) begin
      win_op[join_index]   <= tcp_op;
      win_pkt[join_index]  <= tcp_pkt;
      win_flow[join_index] <= tcp_flow;
      win_slot[join_index] <= tcp_slot;
      win_seq[join_index]  <= tcp_seq;
    end
    for (move = 0; move < ENGINES; move = move + 1) begin
      if (start_fire && start_engine[move]) engine_slot[move] <= win_slot[start_index];
    end
  end

  // ==========================================================================
  // Slots of records whose writes all failed
  // ==========================================================================
  // A record of such a slot is undefined in DRAM and is never read again.
  // Write responses come one per cycle, so at most one engine adds or
  // removes a slot in a cycle.
  localparam integer STALE = EL_RSM_STALE_SLOTS;

  reg [EL_SLOT_W-1:0] stale_slot[0:STALE-1];
  reg [STALE-1:0] stale_valid;
  reg [STALE-1:0] stale_pick;
  reg [STALE-1:0] stale_drop;
  reg stale_start;
  reg [EL_SLOT_W-1:0] stale_add_slot;
  integer stale_index;
  integer stale_engine;

  always @* begin
    stale_pick = {STALE{1'b0}};
    for (stale_index = STALE - 1; stale_index >= 0; stale_index = stale_index - 1) begin
      if (!stale_valid[stale_index]) begin
        stale_pick = {STALE{1'b0}};
        stale_pick[stale_index] = 1'b1;
      end
    end
    stale_start = 1'b0;
    stale_drop = {STALE{1'b0}};
    stale_add_slot = engine_slot[0];
    for (stale_engine = 0; stale_engine < ENGINES; stale_engine = stale_engine + 1) begin
      stale_mine[stale_engine] = 1'b0;
      if (stale_add[stale_engine]) stale_add_slot = engine_slot[stale_engine];
      for (stale_index = 0; stale_index < STALE; stale_index = stale_index + 1) begin
        if (stale_valid[stale_index] && (stale_slot[stale_index] == engine_slot[stale_engine])) begin
          stale_mine[stale_engine] = 1'b1;
          if (stale_remove[stale_engine]) stale_drop[stale_index] = 1'b1;
        end
      end
    end
    for (stale_index = 0; stale_index < STALE; stale_index = stale_index + 1) begin
      if (stale_valid[stale_index] && (stale_slot[stale_index] == win_slot[start_index])) begin
        stale_start = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_valid <= {STALE{1'b0}};
    end else if (|stale_remove) begin
      stale_valid <= stale_valid & ~stale_drop;
    end else if (|stale_add) begin
      stale_valid <= stale_valid | stale_pick;
    end
  end

  integer stale_write;
  always @(posedge clk) begin
    for (stale_write = 0; stale_write < STALE; stale_write = stale_write + 1) begin
      if (!(|stale_remove) && (|stale_add) && stale_pick[stale_write]) begin
        stale_slot[stale_write] <= stale_add_slot;
      end
    end
  end

  assign stale_full = &stale_valid;
  assign hold_waiting = |(win_valid & win_full_only);
  assign eng_stale = stale_start;
  assign idle = (win_count == {WINDOW_W{1'b0}});

endmodule
