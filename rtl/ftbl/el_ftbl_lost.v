// ============================================================================
// el_ftbl_lost.v : slots whose loss is kept on chip
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_lost (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // write-back outcomes, inserts, deletes and aging steps
    input  wire                 update_valid,
    input  wire                 update_record,
    input  wire [EL_SLOT_W-1:0] update_slot,
    input  wire                 update_gen,
    input  wire                 update_held,
    output wire                 room,

    // kick-out moves into an entry
    input wire                 drop_valid,
    input wire [EL_SLOT_W-1:0] drop_slot,

    // lookups and sweep steps
    input  wire [EL_SLOT_W-1:0] query_slot,
    output wire                 query_hit,
    output wire                 query_gen,
    output wire                 query_held,

    // kick-out victims
    input  wire [EL_SLOT_W-1:0] victim_slot,
    output wire                 victim_hit
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer SLOTS = EL_FT_LOST_SLOTS;

  // ==========================================================================
  // Table
  // ==========================================================================
  reg [    SLOTS-1:0] valid_q;
  reg [EL_SLOT_W-1:0] slot_q          [0:SLOTS-1];
  reg [    SLOTS-1:0] gen_q;
  reg [    SLOTS-1:0] held_q;

  // An update is applied in the cycle after its operation ended, which is
  // before that operation releases its bucket lock.
  reg                 update_valid_q;
  reg                 update_record_q;
  reg [EL_SLOT_W-1:0] update_slot_q;
  reg                 update_gen_q;
  reg                 update_held_q;
  reg                 drop_valid_q;
  reg [EL_SLOT_W-1:0] drop_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      drop_valid_q   <= 1'b0;
    end else begin
      update_valid_q <= update_valid && !clear;
      drop_valid_q   <= drop_valid && !clear;
    end
  end

  always @(posedge clk) begin
    if (drop_valid) drop_slot_q <= drop_slot;
  end

  always @(posedge clk) begin
    if (update_valid) begin
      update_record_q <= update_record;
      update_slot_q   <= update_slot;
      update_gen_q    <= update_gen;
      update_held_q   <= update_held;
    end
  end

  // ==========================================================================
  // Compares
  // ==========================================================================
  reg     [SLOTS-1:0] update_match;
  reg     [SLOTS-1:0] known_match;
  reg     [SLOTS-1:0] drop_match;
  reg     [SLOTS-1:0] query_match;
  reg     [SLOTS-1:0] victim_match;
  reg     [SLOTS-1:0] free_first;
  reg                 free_found;
  integer             entry_index;

  always @(*) begin
    free_first = {SLOTS{1'b0}};
    free_found = 1'b0;
    for (entry_index = 0; entry_index < SLOTS; entry_index = entry_index + 1) begin
      update_match[entry_index] = valid_q[entry_index] && slot_q[entry_index] == update_slot_q;
      known_match[entry_index]  = valid_q[entry_index] && slot_q[entry_index] == update_slot;
      drop_match[entry_index]   = valid_q[entry_index] && slot_q[entry_index] == drop_slot_q;
      query_match[entry_index]  = valid_q[entry_index] && slot_q[entry_index] == query_slot;
      victim_match[entry_index] = valid_q[entry_index] && slot_q[entry_index] == victim_slot;
      if (!valid_q[entry_index] && !free_found) begin
        free_first[entry_index] = 1'b1;
        free_found              = 1'b1;
      end
    end
  end

  // A slot is entered once, so at most one entry matches.
  assign query_hit  = |query_match;
  assign query_gen  = |(query_match & gen_q);
  assign query_held = |(query_match & held_q);
  assign victim_hit = |victim_match;

  // A slot already in the table keeps its place. Otherwise the update in
  // flight may take the last free entry.
  wire [SLOTS-1:0] free = ~valid_q;
  wire             free_two = |(free & (free - 1'b1));
  assign room = (|known_match) || ((update_valid_q && update_record_q) ? free_two : |free);

  // ==========================================================================
  // Update
  // ==========================================================================
  wire [SLOTS-1:0] update_place = (|update_match) ? update_match : free_first;
  wire [SLOTS-1:0] record_place = (update_valid_q && update_record_q) ? update_place : {SLOTS{1'b0}};
  wire [SLOTS-1:0] remove_place = (update_valid_q && !update_record_q) ? update_match : {SLOTS{1'b0}};

  // A move writes its target entry whole, so a slot left in the table over a
  // free entry by a delete whose write failed leaves it. The move and the
  // update in the same cycle hold different buckets.
  wire [SLOTS-1:0] drop_place = drop_valid_q ? drop_match : {SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {SLOTS{1'b0}};
    end else if (clear) begin
      valid_q <= {SLOTS{1'b0}};
    end else begin
      valid_q <= (valid_q | record_place) & ~remove_place & ~drop_place;
    end
  end

  integer place_index;

  always @(posedge clk) begin
    for (place_index = 0; place_index < SLOTS; place_index = place_index + 1) begin
      if (update_valid_q && update_record_q && update_place[place_index]) begin
        slot_q[place_index] <= update_slot_q;
        gen_q[place_index]  <= update_gen_q;
        held_q[place_index] <= update_held_q;
      end
    end
  end

endmodule
