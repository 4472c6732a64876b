// ============================================================================
// el_fcache_hold.v : hold timers of flows evicted with held segments
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_hold #(
    parameter integer HOLDS    = EL_FC_HOLDS,
    parameter integer HOLD_W   = EL_FC_HOLD_W,
    parameter integer LANES    = EL_FC_HOLD_LANES,
    parameter integer LANE_W   = EL_FC_HOLD_LANE_W,
    parameter integer VICTIMS  = EL_FC_VICTIMS,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer SLOT_W   = EL_SLOT_W,
    parameter integer FLOW_W   = EL_FLOW_W,
    // derived, never set by an instance
    parameter integer WORD_W   = HOLD_W - LANE_W,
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

    // way of an eviction or a sweep step, read with its context
    input wire              index_read_valid,
    input wire [FLOW_W-1:0] index_read_flow,

    // evicted context and its timer, or a swept way that holds nothing
    input wire                off_valid,
    input wire                off_evict,
    input wire [VICTIM_W-1:0] off_victim,
    input wire                off_hold,
    input wire [  SLOT_W-1:0] off_slot,
    input wire [EL_FCE_W-1:0] off_word,

    // write-back of a victim acknowledged by the table
    input wire                written_valid,
    input wire [VICTIM_W-1:0] written_victim,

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
  localparam integer WORDS = HOLDS / LANES;
  localparam [HOLD_W:0] HOLDS_COUNT = HOLDS[HOLD_W:0];
  localparam [HOLD_W:0] LANES_ROUND = LANES[HOLD_W:0] - 1'b1;
  localparam integer LOADS = 4;
  localparam integer LOAD_COUNT_W = 3;

  // free list words of four indices
  localparam integer FREE_PACK = 4;
  localparam integer FREE_LOW_W = 2;
  localparam integer FREE_COUNT_W = 3;
  localparam integer FREE_WORDS = HOLDS / FREE_PACK;
  localparam integer FREE_WORD_W = HOLD_W - FREE_LOW_W;
  localparam [FREE_COUNT_W-1:0] FREE_PACK_COUNT = FREE_PACK[FREE_COUNT_W-1:0];

  // Entry: valid, direction, lowest held sequence, held count, start time,
  // slot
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
  // through the two sweep stages. A sweep step reads it in the same cycle of
  // the context port. An index read as an install writes the way is the old
  // one, which names another slot than the context read.
  wire [HOLD_W-1:0] way_stamp;

  el_ram_1r1w #(
      .WIDTH(HOLD_W),
      .DEPTH(FLOWS)
  ) u_way (
      .clk  (clk),
      .re   (index_read_valid),
      .raddr(index_read_flow),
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
  // A record or a scan step enters per cycle and reads the word of LANES
  // entries that holds its entry; the words are registered, and the decision
  // writes one entry two cycles after the read. The two writes issued since
  // a read are forwarded to it. Records never wait, so the scan gives way to
  // them.
  reg [HOLD_W:0] fresh;
  reg [HOLD_W:0] used;
  reg [WORD_W-1:0] scan_cursor;
  wire scan_rewind;
  wire [LOAD_COUNT_W-1:0] load_count;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [HOLD_W:0] fresh_round = fresh + LANES_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W:0] fresh_words = fresh_round[HOLD_W:LANE_W];

  reg b_valid;
  reg b_record;
  reg b_evict;
  reg [WORD_W-1:0] b_word;
  reg [LANE_W-1:0] b_lane;
  reg [VICTIM_W-1:0] b_victim;
  reg b_hold;
  reg [SLOT_W-1:0] b_slot;
  reg [EL_FCE_W-1:0] b_timer;

  reg c_valid;
  reg c_record;
  reg c_evict;
  reg [WORD_W-1:0] c_word;
  reg [LANE_W-1:0] c_lane;
  reg [VICTIM_W-1:0] c_victim;
  reg c_hold;
  reg [SLOT_W-1:0] c_slot;
  reg [EL_FCE_W-1:0] c_timer;
  reg [LANES*E_W-1:0] c_ram_words;

  // scan steps in flight hold a place in the load queue
  wire [LOAD_COUNT_W-1:0] scan_flight = {{(LOAD_COUNT_W - 1) {1'b0}}, b_valid && !b_record} +
      {{(LOAD_COUNT_W - 1) {1'b0}}, c_valid && !c_record};
  wire load_room = (load_count + scan_flight) < LOADS[LOAD_COUNT_W-1:0];
  wire scan_step = !off_valid && !quiesce && load_room && (used != {(HOLD_W + 1) {1'b0}});
  wire a_valid = off_valid || scan_step;
  wire [WORD_W-1:0] a_word = off_valid ? hint_check[HOLD_W-1:LANE_W] : scan_cursor;
  wire [LANES*E_W-1:0] entry_rdata;

  reg entry_we;
  reg [WORD_W-1:0] entry_word;
  reg [LANE_W-1:0] entry_lane;
  reg [E_W-1:0] entry_wdata;

  // One RAM per lane, so that a decision writes its entry alone
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      el_ram_1r1w #(
          .WIDTH(E_W),
          .DEPTH(WORDS)
      ) u_entry (
          .clk  (clk),
          .re   (a_valid),
          .raddr(a_word),
          .rdata(entry_rdata[lane*E_W+:E_W]),
          .we   (entry_we && (entry_lane == lane)),
          .waddr(entry_word),
          .wdata(entry_wdata)
      );
    end
  endgenerate

  wire [WORD_W:0] cursor_next = {1'b0, scan_cursor} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cursor <= {WORD_W{1'b0}};
      b_valid     <= 1'b0;
      c_valid     <= 1'b0;
    end else begin
      if (scan_rewind) begin
        scan_cursor <= c_word;
      end else if (scan_step) begin
        scan_cursor <= (cursor_next >= fresh_words) ? {WORD_W{1'b0}} : cursor_next[WORD_W-1:0];
      end
      b_valid <= a_valid;
      c_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    b_record    <= off_valid;
    b_evict     <= off_evict;
    b_word      <= a_word;
    b_lane      <= hint_check[LANE_W-1:0];
    b_victim    <= off_victim;
    b_hold      <= off_hold;
    b_slot      <= off_slot;
    b_timer     <= off_word;
    c_record    <= b_record;
    c_evict     <= b_evict;
    c_word      <= b_word;
    c_lane      <= b_lane;
    c_victim    <= b_victim;
    c_hold      <= b_hold;
    c_slot      <= b_slot;
    c_timer     <= b_timer;
    c_ram_words <= entry_rdata;
  end

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  reg              w1_valid;
  reg [WORD_W-1:0] w1_word;
  reg [LANE_W-1:0] w1_lane;
  reg [   E_W-1:0] w1_data;
  reg              w2_valid;
  reg [WORD_W-1:0] w2_word;
  reg [LANE_W-1:0] w2_lane;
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
    w1_word <= entry_word;
    w1_lane <= entry_lane;
    w1_data <= entry_wdata;
    w2_word <= w1_word;
    w2_lane <= w1_lane;
    w2_data <= w1_data;
  end

  // ==========================================================================
  // Entries of victims not yet written back
  // ==========================================================================
  // A hold load reads the flow's held bit in the table, which the victim's
  // write-back sets. An entry that an eviction made or updated is therefore
  // not released until that write-back is acknowledged, even when it is due
  // at once; the scan finds it on a later pass.
  reg [VICTIMS-1:0] pend_valid;
  reg [ HOLD_W-1:0] pend_index[0:VICTIMS-1];
  reg [  LANES-1:0] c_pending;
  integer pend_scan;

  always @* begin
    c_pending = {LANES{1'b0}};
    for (pend_scan = 0; pend_scan < VICTIMS; pend_scan = pend_scan + 1) begin
      if (pend_valid[pend_scan] && (pend_index[pend_scan][HOLD_W-1:LANE_W] == c_word)) begin
        c_pending = c_pending | ({{(LANES - 1) {1'b0}}, 1'b1} << pend_index[pend_scan][LANE_W-1:0]);
      end
    end
  end

  // Entries at and above the fresh count were never written.
  reg [LANES*E_W-1:0] c_entries;
  reg [LANES-1:0] c_live;
  reg [LANES-1:0] c_due;
  reg [31:0] lane_age;
  integer scan_lane;

  always @* begin
    c_entries = c_ram_words;
    c_live    = {LANES{1'b0}};
    c_due     = {LANES{1'b0}};
    lane_age  = 32'd0;
    for (scan_lane = 0; scan_lane < LANES; scan_lane = scan_lane + 1) begin
      if (w2_valid && (w2_word == c_word) && (w2_lane == scan_lane[LANE_W-1:0])) begin
        c_entries[scan_lane*E_W+:E_W] = w2_data;
      end
      if (w1_valid && (w1_word == c_word) && (w1_lane == scan_lane[LANE_W-1:0])) begin
        c_entries[scan_lane*E_W+:E_W] = w1_data;
      end
      c_live[scan_lane] = c_entries[scan_lane*E_W+E_VALID] &&
          ({1'b0, c_word, scan_lane[LANE_W-1:0]} < fresh);
      lane_age = now_q - c_entries[scan_lane*E_W+E_SINCE_LSB+:32];
      c_due[scan_lane] = c_live[scan_lane] && (lane_age >= timeout_q) && !c_pending[scan_lane];
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  wire [E_W-1:0] c_entry = c_entries[c_lane*E_W+:E_W];
  wire [HOLD_W-1:0] c_index = {c_word, c_lane};
  wire c_entry_live = c_live[c_lane];
  wire [31:0] entry_age = now_q - c_entry[E_SINCE_LSB+:32];
  wire [31:0] timer_age = now_q - c_timer[EL_FCE_SINCE_LSB+:32];
  wire c_own = c_entry_live && (c_entry[E_SLOT_LSB+:SLOT_W] == c_slot);

  // An entry that watches the same segment keeps the earlier start, because
  // the resident timer restarts when the flow returns to the cache.
  wire c_same = (c_entry[E_DIR] == c_timer[EL_FCE_DIR]) &&
      (c_entry[E_LOW_LSB+:32] == c_timer[EL_FCE_LOW_LSB+:32]);
  wire [31:0] keep_since = (c_same && (entry_age > timer_age)) ? c_entry[E_SINCE_LSB+:32] :
      c_timer[EL_FCE_SINCE_LSB+:32];

  // A scan step releases its lowest due entry and reads its word again while
  // another entry of it is due.
  reg [LANE_W-1:0] due_lane;
  integer due_scan;
  always @* begin
    due_lane = {LANE_W{1'b0}};
    for (due_scan = LANES - 1; due_scan >= 0; due_scan = due_scan - 1) begin
      if (c_due[due_scan]) due_lane = due_scan[LANE_W-1:0];
    end
  end

  wire scan_decide = c_valid && !c_record;
  wire [E_W-1:0] due_entry = c_entries[due_lane*E_W+:E_W];
  wire due_more = (c_due & (c_due - 1'b1)) != {LANES{1'b0}};
  assign scan_rewind = scan_decide && due_more;

  wire free_valid;
  wire [HOLD_W-1:0] free_head;
  wire fresh_left = fresh != HOLDS_COUNT;
  wire new_entry = c_valid && c_record && c_evict && c_hold && !c_own;
  // Freed entries are taken before unused ones, so the scan covers no more
  // entries than were ever in use at once.
  wire alloc_any = fresh_left || free_valid;
  wire alloc = new_entry && alloc_any;
  wire [HOLD_W-1:0] alloc_index = free_valid ? free_head : fresh[HOLD_W-1:0];
  wire free_pop = alloc && free_valid;

  // Due entries leave the table, and so do the entries of victims and swept
  // ways that hold nothing
  wire release_due = scan_decide && (c_due != {LANES{1'b0}});
  wire release_own = c_valid && c_record && !c_hold && c_own;
  wire update_own = c_valid && c_record && c_evict && c_hold && c_own;
  wire free_push = release_due || release_own;
  wire [HOLD_W-1:0] free_index = release_due ? {c_word, due_lane} : c_index;

  reg [E_W-1:0] timer_entry;
  always @* begin
    timer_entry = {E_W{1'b0}};
    timer_entry[E_VALID] = 1'b1;
    timer_entry[E_DIR] = c_timer[EL_FCE_DIR];
    timer_entry[E_LOW_LSB+:32] = c_timer[EL_FCE_LOW_LSB+:32];
    timer_entry[E_COUNT_LSB+:4] = c_timer[EL_FCE_COUNT_LSB+:4];
    timer_entry[E_SINCE_LSB+:32] = update_own ? keep_since : c_timer[EL_FCE_SINCE_LSB+:32];
    timer_entry[E_SLOT_LSB+:SLOT_W] = c_slot;
  end

  always @* begin
    entry_we    = update_own || alloc || free_push;
    entry_word  = alloc ? alloc_index[HOLD_W-1:LANE_W] : c_word;
    entry_lane  = alloc ? alloc_index[LANE_W-1:0] : release_due ? due_lane : c_lane;
    entry_wdata = release_due ? {due_entry[E_W-1:1], 1'b0} :
        release_own ? {c_entry[E_W-1:1], 1'b0} : timer_entry;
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

  // ==========================================================================
  // Free list
  // ==========================================================================
  // Freed indices are packed FREE_PACK to a RAM word, so that a macro word
  // holds four indices instead of one. A push collects in the input buffer,
  // which is written to the RAM when full; a pop takes the output buffer,
  // refilled from the RAM, and otherwise the input buffer, so that no free
  // index waits in a partial word.
  reg [FREE_PACK*HOLD_W-1:0] free_in_buf;
  reg [FREE_COUNT_W-1:0] free_in_count;
  reg [FREE_PACK*HOLD_W-1:0] free_out_buf;
  reg [FREE_COUNT_W-1:0] free_out_count;

  /* verilator lint_off UNUSEDSIGNAL */
  wire free_ram_in_ready;
  wire [FREE_WORD_W:0] free_ram_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire free_ram_valid;
  wire [FREE_PACK*HOLD_W-1:0] free_ram_head;

  wire free_in_full = free_in_count == FREE_PACK_COUNT;
  wire free_from_out = free_out_count != {FREE_COUNT_W{1'b0}};
  wire free_pop_out = free_pop && free_from_out;
  wire free_pop_in = free_pop && !free_from_out;
  wire free_flush = free_push && !free_pop_in && free_in_full;
  wire free_refill = !free_from_out && free_ram_valid;
  // room for a push, read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_in_ready = !free_in_full || free_ram_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FREE_COUNT_W-1:0] free_out_top = free_out_count - 1'b1;
  wire [FREE_COUNT_W-1:0] free_in_top = free_in_count - 1'b1;

  assign free_valid = free_from_out || (free_in_count != {FREE_COUNT_W{1'b0}});
  assign free_head  = free_from_out ? free_out_buf[free_out_top[FREE_LOW_W-1:0]*HOLD_W+:HOLD_W] :
      free_in_buf[free_in_top[FREE_LOW_W-1:0]*HOLD_W+:HOLD_W];

  el_fifo_sram #(
      .WIDTH(FREE_PACK * HOLD_W),
      .DEPTH(FREE_WORDS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_flush),
      .in_ready (free_ram_in_ready),
      .in_data  (free_in_buf),
      .out_valid(free_ram_valid),
      .out_ready(free_refill),
      .out_data (free_ram_head),
      .count    (free_ram_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_in_count  <= {FREE_COUNT_W{1'b0}};
      free_out_count <= {FREE_COUNT_W{1'b0}};
    end else begin
      if (free_flush) begin
        free_in_count <= {{(FREE_COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (free_push && !free_pop_in) begin
        free_in_count <= free_in_count + 1'b1;
      end else if (free_pop_in && !free_push) begin
        free_in_count <= free_in_top;
      end
      if (free_refill) begin
        free_out_count <= FREE_PACK_COUNT;
      end else if (free_pop_out) begin
        free_out_count <= free_out_top;
      end
    end
  end

  // A push in the cycle of a pop from the input buffer takes the popped place.
  always @(posedge clk) begin
    if (free_flush) begin
      free_in_buf[0+:HOLD_W] <= free_index;
    end else if (free_push && free_pop_in) begin
      free_in_buf[free_in_top[FREE_LOW_W-1:0]*HOLD_W+:HOLD_W] <= free_index;
    end else if (free_push) begin
      free_in_buf[free_in_count[FREE_LOW_W-1:0]*HOLD_W+:HOLD_W] <= free_index;
    end
    if (free_refill) free_out_buf <= free_ram_head;
  end

  // A holding victim with no entry of its own and none free keeps no
  // off-chip timer; its hold timeout applies once it returns to the cache.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid <= 1'b0;
    end else begin
      stamp_valid <= c_valid && c_record && c_evict;
    end
  end

  wire pend_set = c_valid && c_record && c_evict && c_hold && (alloc || update_own);
  wire [HOLD_W-1:0] pend_entry = alloc ? alloc_index : c_index;
  integer pend_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= {VICTIMS{1'b0}};
    end else begin
      for (pend_write = 0; pend_write < VICTIMS; pend_write = pend_write + 1) begin
        if (pend_set && (c_victim == pend_write[VICTIM_W-1:0])) begin
          pend_valid[pend_write] <= 1'b1;
        end else if (written_valid && (written_victim == pend_write[VICTIM_W-1:0])) begin
          pend_valid[pend_write] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pend_set) pend_index[c_victim] <= pend_entry;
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
    due_aux[EL_AUX_LOWSEQ_LSB+:32] = due_entry[E_LOW_LSB+:32];
    due_aux[EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = due_entry[E_COUNT_LSB+:EL_AUX_COUNT_W];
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
      .in_data  ({due_aux, due_entry[E_DIR], due_entry[E_SLOT_LSB+:SLOT_W]}),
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
