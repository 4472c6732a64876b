// ============================================================================
// el_fcache_hold.v : hold timers of flows evicted with held segments
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_hold #(
    parameter integer HOLDS    = EL_FC_HOLDS,
    parameter integer HOLD_W   = EL_FC_HOLD_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer SLOT_W   = EL_SLOT_W,
    parameter integer FLOW_W   = EL_FLOW_W,
    // derived, never set by an instance
    parameter integer LOAD_W   = SLOT_W + 1 + EL_AUX_W
) (
    input wire clk,
    input wire rst_n,

    input wire [EL_TIME_W-1:0] cfg_hold_timeout,
    input wire [EL_TIME_W-1:0] now,
    input wire                 quiesce,

    // entry index of each installed flow
    input wire              install_valid,
    input wire [FLOW_W-1:0] install_flow,
    input wire [HOLD_W-1:0] install_stamp,

    // way of an eviction, read as its context leaves the bank
    input wire              evict_read_valid,
    input wire [FLOW_W-1:0] evict_read_flow,

    // evicted context and its timer from the resident sweep
    input wire                off_valid,
    input wire [VICTIM_W-1:0] off_victim,
    input wire                off_hold,
    input wire [  SLOT_W-1:0] off_slot,
    input wire [EL_FCE_W-1:0] off_word,

    // entry index of each victim, for its write-back
    output reg                stamp_valid,
    output reg [VICTIM_W-1:0] stamp_victim,
    output reg [  HOLD_W-1:0] stamp_index,
    output reg                stamp_dirty,

    // hold loads to the flow table
    output wire                load_valid,
    input  wire                load_ready,
    output wire [  SLOT_W-1:0] load_slot,
    output wire                load_dir,
    output wire [EL_AUX_W-1:0] load_aux,

    output wire idle
);

  // ==========================================================================
  // Sizes and entry layout
  // ==========================================================================
  localparam integer FLOWS = 1 << FLOW_W;
  localparam [HOLD_W:0] HOLDS_COUNT = HOLDS[HOLD_W:0];
  localparam integer LOADS = 4;
  localparam integer LOAD_COUNT_W = 3;

  // Entry word: valid, direction, lowest held sequence, held count, start
  // time, slot
  localparam integer E_VALID = 0;
  localparam integer E_DIR = 1;
  localparam integer E_LOW_LSB = 2;
  localparam integer E_COUNT_LSB = 34;
  localparam integer E_SINCE_LSB = 38;
  localparam integer E_SLOT_LSB = 70;
  localparam integer E_W = E_SLOT_LSB + SLOT_W;

  // ==========================================================================
  // Entry index of every way
  // ==========================================================================
  // The index of an evicted way is read as its context leaves the bank, a
  // cycle before an install can write the way, and follows the record
  // through the two sweep stages.
  wire [HOLD_W-1:0] way_stamp;

  el_ram_1r1w #(
      .WIDTH(HOLD_W),
      .DEPTH(FLOWS)
  ) u_way (
      .clk  (clk),
      .re   (evict_read_valid),
      .raddr(evict_read_flow),
      .rdata(way_stamp),
      .we   (install_valid),
      .waddr(install_flow),
      .wdata(install_stamp)
  );

  reg [HOLD_W-1:0] hint_eval;
  reg [HOLD_W-1:0] hint_check;

  always @(posedge clk) begin
    hint_eval  <= way_stamp;
    hint_check <= hint_eval;
  end

  // ==========================================================================
  // Time
  // ==========================================================================
  reg [EL_TIME_W-1:0] now_q;
  reg [EL_TIME_W-1:0] timeout_q;

  always @(posedge clk) begin
    now_q     <= now;
    timeout_q <= cfg_hold_timeout;
  end

  // ==========================================================================
  // Entry pipeline
  // ==========================================================================
  // An eviction record or a scan step enters per cycle and reads its entry;
  // the word is registered, and the decision writes the entry two cycles
  // after the read. The two writes issued since a read are forwarded to it.
  // Eviction records never wait, so the scan gives way to them.
  reg [HOLD_W:0] fresh;
  reg [HOLD_W:0] used;
  reg [HOLD_W-1:0] scan_cursor;
  wire [LOAD_COUNT_W-1:0] load_count;

  reg b_valid;
  reg b_evict;
  reg [HOLD_W-1:0] b_index;
  reg [VICTIM_W-1:0] b_victim;
  reg b_hold;
  reg [SLOT_W-1:0] b_slot;
  reg [EL_FCE_W-1:0] b_timer;

  reg c_valid;
  reg c_evict;
  reg [HOLD_W-1:0] c_index;
  reg [VICTIM_W-1:0] c_victim;
  reg c_hold;
  reg [SLOT_W-1:0] c_slot;
  reg [EL_FCE_W-1:0] c_timer;
  reg [E_W-1:0] c_ram_word;

  // scan steps in flight hold a place in the load queue
  wire [LOAD_COUNT_W-1:0] scan_flight = {{(LOAD_COUNT_W - 1) {1'b0}}, b_valid && !b_evict} +
      {{(LOAD_COUNT_W - 1) {1'b0}}, c_valid && !c_evict};
  wire load_room = (load_count + scan_flight) < LOADS[LOAD_COUNT_W-1:0];
  wire scan_step = !off_valid && !quiesce && load_room && (used != {(HOLD_W + 1) {1'b0}});
  wire a_valid = off_valid || scan_step;
  wire [HOLD_W-1:0] a_index = off_valid ? hint_check : scan_cursor;
  wire [E_W-1:0] entry_rdata;

  reg entry_we;
  reg [HOLD_W-1:0] entry_waddr;
  reg [E_W-1:0] entry_wdata;

  el_ram_1r1w #(
      .WIDTH(E_W),
      .DEPTH(HOLDS)
  ) u_entry (
      .clk  (clk),
      .re   (a_valid),
      .raddr(a_index),
      .rdata(entry_rdata),
      .we   (entry_we),
      .waddr(entry_waddr),
      .wdata(entry_wdata)
  );

  wire [HOLD_W:0] cursor_next = {1'b0, scan_cursor} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cursor <= {HOLD_W{1'b0}};
      b_valid     <= 1'b0;
      c_valid     <= 1'b0;
    end else begin
      if (scan_step) begin
        scan_cursor <= (cursor_next >= fresh) ? {HOLD_W{1'b0}} : cursor_next[HOLD_W-1:0];
      end
      b_valid <= a_valid;
      c_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    b_evict    <= off_valid;
    b_index    <= a_index;
    b_victim   <= off_victim;
    b_hold     <= off_hold;
    b_slot     <= off_slot;
    b_timer    <= off_word;
    c_evict    <= b_evict;
    c_index    <= b_index;
    c_victim   <= b_victim;
    c_hold     <= b_hold;
    c_slot     <= b_slot;
    c_timer    <= b_timer;
    c_ram_word <= entry_rdata;
  end

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  reg              w1_valid;
  reg [HOLD_W-1:0] w1_addr;
  reg [   E_W-1:0] w1_data;
  reg              w2_valid;
  reg [HOLD_W-1:0] w2_addr;
  reg [   E_W-1:0] w2_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      w1_valid <= entry_we;
      w2_valid <= w1_valid;
    end
  end

  always @(posedge clk) begin
    w1_addr <= entry_waddr;
    w1_data <= entry_wdata;
    w2_addr <= w1_addr;
    w2_data <= w1_data;
  end

  // Entries at and above the fresh count were never written.
  wire [E_W-1:0] c_word = (w1_valid && (w1_addr == c_index)) ? w1_data :
      (w2_valid && (w2_addr == c_index)) ? w2_data : c_ram_word;
  wire c_live = c_word[E_VALID] && ({1'b0, c_index} < fresh);

  // ==========================================================================
  // Decision
  // ==========================================================================
  wire [31:0] word_age = now_q - c_word[E_SINCE_LSB+:32];
  wire [31:0] timer_age = now_q - c_timer[EL_FCE_SINCE_LSB+:32];
  wire c_due = c_live && (word_age >= timeout_q);
  wire c_own = c_live && (c_word[E_SLOT_LSB+:SLOT_W] == c_slot);

  // An entry that watches the same segment keeps the earlier start, because
  // the resident timer restarts when the flow returns to the cache.
  wire c_same = (c_word[E_DIR] == c_timer[EL_FCE_DIR]) &&
      (c_word[E_LOW_LSB+:32] == c_timer[EL_FCE_LOW_LSB+:32]);
  wire [31:0] keep_since = (c_same && (word_age > timer_age)) ? c_word[E_SINCE_LSB+:32] :
      c_timer[EL_FCE_SINCE_LSB+:32];

  wire free_valid;
  wire [HOLD_W-1:0] free_head;
  wire fresh_left = fresh != HOLDS_COUNT;
  wire new_entry = c_valid && c_evict && c_hold && !c_own;
  // Freed entries are taken before unused ones, so the scan covers no more
  // entries than were ever in use at once.
  wire alloc_any = fresh_left || free_valid;
  wire alloc = new_entry && alloc_any;
  wire [HOLD_W-1:0] alloc_index = free_valid ? free_head : fresh[HOLD_W-1:0];
  wire free_pop = alloc && free_valid;

  // due entries and entries of victims that hold nothing leave the table
  wire release_due = c_valid && !c_evict && c_due;
  wire release_own = c_valid && c_evict && !c_hold && c_own;
  wire update_own = c_valid && c_evict && c_hold && c_own;
  wire free_push = release_due || release_own;

  reg [E_W-1:0] timer_word;
  always @* begin
    timer_word = {E_W{1'b0}};
    timer_word[E_VALID] = 1'b1;
    timer_word[E_DIR] = c_timer[EL_FCE_DIR];
    timer_word[E_LOW_LSB+:32] = c_timer[EL_FCE_LOW_LSB+:32];
    timer_word[E_COUNT_LSB+:4] = c_timer[EL_FCE_COUNT_LSB+:4];
    timer_word[E_SINCE_LSB+:32] = update_own ? keep_since : c_timer[EL_FCE_SINCE_LSB+:32];
    timer_word[E_SLOT_LSB+:SLOT_W] = c_slot;
  end

  always @* begin
    entry_we    = update_own || alloc || free_push;
    entry_waddr = alloc ? alloc_index : c_index;
    entry_wdata = free_push ? {c_word[E_W-1:1], 1'b0} : timer_word;
  end

  // entries ever taken, and entries valid now
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= {(HOLD_W + 1) {1'b0}};
      used  <= {(HOLD_W + 1) {1'b0}};
    end else begin
      if (alloc && !free_valid) fresh <= fresh + 1'b1;
      used <= used + {{HOLD_W{1'b0}}, alloc} - {{HOLD_W{1'b0}}, free_push};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire            free_in_ready;
  wire [HOLD_W:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo_sram #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLDS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (c_index),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      .count    (free_count)
  );

  // A holding victim with no entry of its own and none free keeps no
  // off-chip timer; its hold timeout applies once it returns to the cache.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid <= 1'b0;
    end else begin
      stamp_valid <= c_valid && c_evict;
    end
  end

  always @(posedge clk) begin
    stamp_victim <= c_victim;
    stamp_index  <= alloc ? alloc_index : update_own ? c_index : {HOLD_W{1'b0}};
    stamp_dirty  <= alloc;
  end

  // ==========================================================================
  // Hold loads
  // ==========================================================================
  reg [EL_AUX_W-1:0] due_aux;
  always @* begin
    due_aux = {EL_AUX_W{1'b0}};
    due_aux[EL_AUX_LOWSEQ_LSB+:32] = c_word[E_LOW_LSB+:32];
    due_aux[EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = c_word[E_COUNT_LSB+:EL_AUX_COUNT_W];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire              load_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOAD_W-1:0] load_head;

  el_fifo #(
      .WIDTH(LOAD_W),
      .DEPTH(LOADS)
  ) u_load (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_due),
      .in_ready (load_in_ready),
      .in_data  ({due_aux, c_word[E_DIR], c_word[E_SLOT_LSB+:SLOT_W]}),
      .out_valid(load_valid),
      .out_ready(load_ready),
      .out_data (load_head),
      .count    (load_count)
  );

  assign load_slot = load_head[0+:SLOT_W];
  assign load_dir = load_head[SLOT_W];
  assign load_aux = load_head[SLOT_W+1+:EL_AUX_W];

  assign idle = !b_valid && !c_valid && !stamp_valid && (load_count == {LOAD_COUNT_W{1'b0}});

endmodule
