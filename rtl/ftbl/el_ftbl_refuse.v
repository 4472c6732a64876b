// ============================================================================
// el_ftbl_refuse.v : remembered failed kick-out searches
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_refuse (
    input wire clk,
    input wire rst_n,

    // insert whose two buckets are full
    input  wire                   check_valid,
    input  wire [ EL_FT_OP_W-1:0] check_op,
    input  wire [EL_BUCKET_W-1:0] check_bucket1,
    input  wire [EL_BUCKET_W-1:0] check_bucket2,
    output wire                   check_take,
    output wire                   result_valid,
    output wire [ EL_FT_OP_W-1:0] result_op,
    output wire                   result_refused,

    // search that found no path and met no lock
    input wire                   record_valid,
    input wire [EL_BUCKET_W-1:0] record_bucket1,
    input wire [EL_BUCKET_W-1:0] record_bucket2,

    // signature block written other than by an insert
    input wire                   change_valid,
    input wire [EL_BUCKET_W-1:0] change_bucket,

    // table clear
    input wire clear
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer ENTRIES = EL_FT_REFUSALS;
  localparam integer ENTRY_W = EL_FT_REFUSAL_W;
  localparam integer BW = EL_BUCKET_W;
  localparam integer TICK_W = EL_FT_REFUSE_TICK_LOG2;
  localparam [EL_FT_REFUSE_AGE_W-1:0] AGE_LAST = {EL_FT_REFUSE_AGE_W{1'b1}};

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Entry e remembers that a search rooted at (first, second) found no path.
  // It is dropped when either bucket is written, and after three to four
  // ticks, so a path that opened further away in the tree is found again.
  reg  [           ENTRIES-1:0] entry_valid_q;
  reg  [EL_FT_REFUSE_AGE_W-1:0] entry_age_q    [0:ENTRIES-1];
  reg  [                BW-1:0] entry_first_q  [0:ENTRIES-1];
  reg  [                BW-1:0] entry_second_q [0:ENTRIES-1];
  reg  [           ENTRY_W-1:0] replace_q;
  reg  [            TICK_W-1:0] tick_count_q;
  reg                           change_valid_q;
  reg  [                BW-1:0] change_bucket_q;

  wire                          tick = &tick_count_q;

  // ==========================================================================
  // Check sequence
  // ==========================================================================
  reg  [                   1:0] check_state_q;
  reg  [        EL_FT_OP_W-1:0] check_op_q;
  reg  [                BW-1:0] check_first_q;
  reg  [                BW-1:0] check_second_q;
  reg                           check_hit_q;
  reg  [           ENTRIES-1:0] compare_hit;
  reg  [           ENTRIES-1:0] change_hit;
  reg  [           ENTRIES-1:0] record_same;
  integer                       index;

  assign check_take = check_state_q == EL_FT_CHECK_IDLE && check_valid;

  always @(*) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      compare_hit[index] = entry_valid_q[index] && entry_first_q[index] == check_first_q
                           && entry_second_q[index] == check_second_q;
      change_hit[index] = entry_first_q[index] == change_bucket_q
                          || entry_second_q[index] == change_bucket_q;
      record_same[index] = entry_valid_q[index] && entry_first_q[index] == record_bucket1
                           && entry_second_q[index] == record_bucket2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= EL_FT_CHECK_IDLE;
      check_hit_q   <= 1'b0;
    end else begin
      case (check_state_q)
        EL_FT_CHECK_IDLE: if (check_valid) check_state_q <= EL_FT_CHECK_COMPARE;
        EL_FT_CHECK_COMPARE: begin
          check_hit_q   <= |compare_hit;
          check_state_q <= EL_FT_CHECK_RESULT;
        end
        default: check_state_q <= EL_FT_CHECK_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (check_take) begin
      check_op_q     <= check_op;
      check_first_q  <= check_bucket1;
      check_second_q <= check_bucket2;
    end
  end

  assign result_valid   = check_state_q == EL_FT_CHECK_RESULT;
  assign result_op      = check_op_q;
  assign result_refused = check_hit_q;

  // ==========================================================================
  // Record, invalidate and age
  // ==========================================================================
  reg               free_any;
  reg [ENTRY_W-1:0] free_entry;

  always @(*) begin
    free_any   = 1'b0;
    free_entry = {ENTRY_W{1'b0}};
    for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
      if (!entry_valid_q[index]) begin
        free_any   = 1'b1;
        free_entry = index[ENTRY_W-1:0];
      end
    end
  end

  wire [ENTRY_W-1:0] record_entry = free_any ? free_entry : replace_q;
  wire record_changed = change_valid_q && (record_bucket1 == change_bucket_q
                                           || record_bucket2 == change_bucket_q);
  wire record_write = record_valid && !record_changed && !(|record_same);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= {ENTRIES{1'b0}};
      replace_q       <= {ENTRY_W{1'b0}};
      tick_count_q    <= {TICK_W{1'b0}};
      change_valid_q  <= 1'b0;
    end else begin
      tick_count_q   <= tick_count_q + 1'b1;
      change_valid_q <= change_valid;
      if (clear) begin
        entry_valid_q <= {ENTRIES{1'b0}};
      end else begin
        for (index = 0; index < ENTRIES; index = index + 1) begin
          if ((change_valid_q && change_hit[index]) || (tick && entry_age_q[index] == AGE_LAST)) begin
            entry_valid_q[index] <= 1'b0;
          end
        end
        if (record_write) begin
          entry_valid_q[record_entry] <= 1'b1;
          if (!free_any) replace_q <= replace_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (change_valid) begin
      change_bucket_q <= change_bucket;
    end
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (tick) begin
        entry_age_q[index] <= entry_age_q[index] + 1'b1;
      end
    end
    if (record_write) begin
      entry_first_q[record_entry]  <= record_bucket1;
      entry_second_q[record_entry] <= record_bucket2;
      entry_age_q[record_entry]    <= {EL_FT_REFUSE_AGE_W{1'b0}};
    end
  end

endmodule
