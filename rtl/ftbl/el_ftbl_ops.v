// ============================================================================
// el_ftbl_ops.v : operation table of the flow table
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_ops (
    input wire clk,
    input wire rst_n,

    // allocation by the request at the head or by the sweep
    input  wire                     head_ready,
    input  wire [EL_FTQ_KIND_W-1:0] head_kind,
    input  wire [ EL_FTQ_TAG_W-1:0] head_tag,
    input  wire [      EL_FP_W-1:0] head_fp,
    input  wire [    EL_SLOT_W-1:0] head_slot,
    input  wire                     head_create,
    input  wire [              7:0] head_age,
    input  wire                     head_gen,
    input  wire                     head_held,
    input  wire                     sweep_alloc,
    input  wire                     sweep_hold,
    input  wire [              2:0] sweep_from,
    input  wire [   EL_FT_OP_W-1:0] sweep_op,
    output wire [   EL_FT_OP_W-1:0] alloc_op,
    output wire                     alloc_any,

    // buckets of the locks
    input wire [EL_FT_OPS*EL_BUCKET_W-1:0] lock_bucket1,
    input wire [EL_FT_OPS*EL_BUCKET_W-1:0] lock_bucket2,

    // address issue and write responses
    input wire [   EL_FT_OPS-1:0] ar_take,
    input wire [   EL_FT_OPS-1:0] aw_take,
    input wire                    axi_bvalid,
    input wire [EL_AXI_FT_TAG_W-1:0] axi_btag,
    input wire [             1:0] axi_bresp,
    input wire                    clear_active,

    // read data and its compare
    input  wire                     r_valid_q,
    input  wire                     r_error_q,
    input  wire [   EL_FT_OP_W-1:0] r_op_q,
    output wire [EL_FT_PHASE_W-1:0] r_phase,
    output wire [              2:0] r_beat,
    output wire [      EL_FP_W-1:0] r_fp,
    output wire [              2:0] r_free,
    output wire                     r_hold,
    input  wire                     r_hit,
    input  wire [              1:0] r_hit_entry,
    input  wire                     r_hit_written,
    input  wire                     r_hit_held,
    input  wire                     r_hit_gen,
    input  wire                     r_space,
    input  wire [              1:0] r_space_entry,
    input  wire                     r_expired,
    input  wire [              1:0] r_expired_entry,
    input  wire [             63:0] r_expired_word,
    input  wire                     r_key_low_equal,
    input  wire                     r_key_high_equal,
    input  wire [              1:0] cfg_untracked,

    // sweep probe
    input  wire                 sweep_probe_answer,
    input  wire                 probe_hit,
    output wire                 sweep_probe_request,
    output wire [  EL_FP_W-1:0] sweep_probe_fp,
    output wire [EL_SLOT_W-1:0] sweep_probe_slot,
    input  wire                 sweep_active,

    // kick-out engine
    input  wire                  kick_busy,
    input  wire [EL_FT_OP_W-1:0] kick_op,
    input  wire                  kick_aw_taken,
    input  wire                  kick_finish,
    input  wire                  kick_found,
    input  wire                  kick_blocked,
    input  wire                  kick_aborted,
    input  wire                  kick_collided,
    input  wire [ EL_SLOT_W-1:0] kick_slot,
    output wire [EL_FT_OP_W-1:0] kick_wait_op,
    output wire                  kick_start,
    output wire                  claim_valid,
    input  wire                  claim_blocked,
    output wire                  kick_writes_done,
    output wire                  kick_error,

    // remembered refusals
    output wire [EL_FT_OP_W-1:0] check_wait_op,
    output wire                  check_any,
    input  wire                  check_take,
    input  wire                  check_result_valid,
    input  wire [EL_FT_OP_W-1:0] check_result_op,
    input  wire                  check_result_refused,

    // answered operation
    input  wire                    build_done,
    input  wire [  EL_FT_OP_W-1:0] build_op,
    input  wire                    age_block,
    output reg  [   EL_FT_OPS-1:0] build_request,
    output wire [             1:0] build_kind,
    output wire [    EL_LKS_W-1:0] build_status,
    output wire                    build_error,
    output wire                    build_read_error,
    output wire                    build_lost,
    output wire                    build_held,
    output wire                    build_hold,
    output wire [EL_FTQ_TAG_W-1:0] build_tag,

    // lock released by a load whose key read has returned
    output wire                  unlock_valid,
    output wire [EL_FT_OP_W-1:0] unlock_op,
    output wire [   EL_SLOT_W-1:0] build_slot,
    output wire [     EL_FP_W-1:0] build_fp,
    output wire                    build_gen,

    // flat operation fields
    output wire [EL_FT_OPS*EL_FT_PHASE_W-1:0] op_phase_flat,
    output wire [            EL_FT_OPS*2-1:0] op_kind_flat,
    output wire [    EL_FT_OPS*EL_SLOT_W-1:0] op_slot_flat,
    output wire [      EL_FT_OPS*EL_FP_W-1:0] op_fp_flat,
    output wire [            EL_FT_OPS*8-1:0] op_age_flat,
    output wire [              EL_FT_OPS-1:0] op_gen_flat,
    output wire [              EL_FT_OPS-1:0] op_held_flat,
    output wire [              EL_FT_OPS-1:0] op_drop_flat,

    // lost-slot table
    output wire [EL_SLOT_W-1:0] lost_query_slot,
    input  wire                 lost_query_hit,
    input  wire                 lost_query_gen,
    input  wire                 lost_query_held,
    input  wire                 lost_room,
    output wire                 lost_update_valid,
    output wire                 lost_update_record,
    output wire [EL_SLOT_W-1:0] lost_update_slot,
    output wire                 lost_update_gen,
    output wire                 lost_update_held
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer OPS = EL_FT_OPS;
  localparam integer OP_W = EL_FT_OP_W;
  localparam integer BW = EL_BUCKET_W;

  // ==========================================================================
  // Operation table
  // ==========================================================================
  reg [    EL_FT_PHASE_W-1:0] op_phase        [0:OPS-1];
  reg [                  1:0] op_kind         [0:OPS-1];
  reg [     EL_FTQ_TAG_W-1:0] op_tag          [0:OPS-1];
  reg [          EL_FP_W-1:0] op_fp           [0:OPS-1];
  reg [        EL_SLOT_W-1:0] op_slot         [0:OPS-1];
  reg [                  1:0] op_status       [0:OPS-1];
  reg [                  2:0] op_beats        [0:OPS-1];
  reg [                  1:0] op_writes       [0:OPS-1];
  reg                         op_error        [0:OPS-1];
  reg                         op_create       [0:OPS-1];
  reg                         op_found        [0:OPS-1];
  reg                         op_space        [0:OPS-1];
  reg [                  2:0] op_free         [0:OPS-1];
  reg                         op_mismatch     [0:OPS-1];
  reg [                  7:0] op_age          [0:OPS-1];
  reg                         op_gen          [0:OPS-1];
  reg                         op_held         [0:OPS-1];
  reg [              OPS-1:0] op_retry;
  reg [EL_FT_CLEAR_TRY_W-1:0] op_clears       [0:OPS-1];
  reg [EL_FT_CLEAR_TRY_W-1:0] op_inserts      [0:OPS-1];
  reg [              OPS-1:0] op_read_failed;
  reg [   EL_FT_SEARCH_W-1:0] op_searches     [0:OPS-1];
  reg [              OPS-1:0] op_clear_failed;
  reg [              OPS-1:0] op_answered;
  reg [              OPS-1:0] op_ctx_failed;
  reg [              OPS-1:0] op_drop;
  reg [              OPS-1:0] op_lost;
  reg [              OPS-1:0] op_entry_set;
  reg [              OPS-1:0] op_hold;

  function automatic [BW-1:0] first_bucket(input [OP_W-1:0] op);
    first_bucket = lock_bucket1[op*BW+:BW];
  endfunction

  function automatic [BW-1:0] second_bucket(input [OP_W-1:0] op);
    second_bucket = lock_bucket2[op*BW+:BW];
  endfunction

  genvar flat;
  generate
    for (flat = 0; flat < OPS; flat = flat + 1) begin : g_flat
      assign op_phase_flat[flat*EL_FT_PHASE_W+:EL_FT_PHASE_W] = op_phase[flat];
      assign op_kind_flat[flat*2+:2]                          = op_kind[flat];
      assign op_slot_flat[flat*EL_SLOT_W+:EL_SLOT_W]          = op_slot[flat];
      assign op_fp_flat[flat*EL_FP_W+:EL_FP_W]                = op_fp[flat];
      assign op_age_flat[flat*8+:8]                           = op_age[flat];
      assign op_gen_flat[flat]                                = op_gen[flat];
      assign op_held_flat[flat]                               = op_held[flat];
      assign op_drop_flat[flat]                               = op_drop[flat];
    end
  endgenerate

  // ==========================================================================
  // Allocation, kick-out and answer selection
  // ==========================================================================
  wire alloc_valid = head_ready || sweep_alloc;

  // The free operation, the insert waiting for the engine and the insert
  // waiting for the refusal check are picked a cycle ahead from the phases.
  // The free operation on offer in this cycle is left out whether it is
  // taken or not, so the allocation never waits for the pick. An insert leaves
  // the two waiting phases only when it is started, and the engine and the
  // check are busy for the next cycles, so the early pick is never stale.
  function automatic [OP_W:0] first_of(input [OPS-1:0] bits);
    reg     [OPS-1:0] prefix;
    reg     [OPS-1:0] onehot;
    integer           shift;
    integer           bit_index;
    integer           position;
    begin
      prefix = bits;
      for (shift = 1; shift < OPS; shift = shift * 2) begin
        prefix = prefix | (prefix << shift);
      end
      onehot = bits & ~(prefix << 1);
      first_of = {OP_W + 1{1'b0}};
      first_of[OP_W] = |bits;
      for (bit_index = 0; bit_index < OP_W; bit_index = bit_index + 1) begin
        for (position = 0; position < OPS; position = position + 1) begin
          if (position[bit_index] && onehot[position]) first_of[bit_index] = 1'b1;
        end
      end
    end
  endfunction

  reg     [OPS-1:0] free_next;
  reg     [OPS-1:0] kick_waiting;
  reg     [OPS-1:0] kick_seated;
  reg     [OPS-1:0] check_waiting;
  reg     [ OP_W:0] alloc_pick_q;
  reg     [ OP_W:0] kick_pick_q;
  reg     [ OP_W:0] check_pick_q;
  integer           pick_index;
  integer           build_index;

  always @(*) begin
    for (pick_index = 0; pick_index < OPS; pick_index = pick_index + 1) begin
      free_next[pick_index] = op_phase[pick_index] == EL_FT_FREE
          && !(alloc_any && alloc_op == pick_index[OP_W-1:0]);
      kick_waiting[pick_index] = op_phase[pick_index] == EL_FT_KICK_WAIT && !op_retry[pick_index];
      kick_seated[pick_index] = op_phase[pick_index] == EL_FT_KICK_WAIT
                                || op_phase[pick_index] == EL_FT_KICK_CLAIM
                                || op_phase[pick_index] == EL_FT_KICK;
      check_waiting[pick_index] = op_phase[pick_index] == EL_FT_REFUSE_CHECK;
    end
  end

  // Seats of the kick-out engine. The registered count can only overstate
  // the seats in use, because a seat is taken only by a check result, at
  // most one every three cycles, which already shows in the phases counted.
  function automatic [OP_W:0] count_of(input [OPS-1:0] bits);
    integer position;
    begin
      count_of = {OP_W + 1{1'b0}};
      for (position = 0; position < OPS; position = position + 1) begin
        count_of = count_of + {{OP_W{1'b0}}, bits[position]};
      end
    end
  endfunction

  localparam [31:0] SEATS_WORD = EL_FT_KICK_SEATS;
  localparam [OP_W:0] SEATS = SEATS_WORD[OP_W:0];

  reg seats_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seats_full_q <= 1'b0;
    end else begin
      seats_full_q <= count_of(kick_seated) >= SEATS;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pick_q <= {OP_W + 1{1'b0}};
      kick_pick_q  <= {OP_W + 1{1'b0}};
      check_pick_q <= {OP_W + 1{1'b0}};
    end else begin
      alloc_pick_q <= first_of(free_next);
      kick_pick_q  <= first_of(kick_waiting);
      check_pick_q <= first_of(check_waiting);
    end
  end

  assign alloc_op      = alloc_pick_q[OP_W-1:0];
  assign alloc_any     = alloc_pick_q[OP_W];
  assign check_wait_op = check_pick_q[OP_W-1:0];
  assign check_any     = check_pick_q[OP_W];
  wire [OP_W-1:0] kick_pick_op = kick_pick_q[OP_W-1:0];
  wire            kick_wait_any = kick_pick_q[OP_W];

  // An insert waiting for the engine holds no lock that the head request
  // respects. The one the engine takes next first claims its buckets: it
  // waits in the claim phase, with locks that everybody respects, until no
  // other operation holds them, and then its search starts.
  reg             claim_valid_q;
  reg  [OP_W-1:0] claim_op_q;
  wire            claim_start = kick_wait_any && !kick_busy && !claim_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= 1'b0;
      claim_op_q    <= {OP_W{1'b0}};
    end else if (claim_start) begin
      claim_valid_q <= 1'b1;
      claim_op_q    <= kick_pick_op;
    end else if (kick_start) begin
      claim_valid_q <= 1'b0;
    end
  end

  assign kick_wait_op = claim_op_q;
  assign claim_valid  = claim_valid_q;

  // A sweep step or write-back that loads its flow on the age port waits
  // while the port is taken.
  always @(*) begin
    for (build_index = 0; build_index < OPS; build_index = build_index + 1) begin
      build_request[build_index] = op_phase[build_index] == EL_FT_RESPOND
          && !(age_block && op_status[build_index] == EL_FT_SWEEP_LOAD
               && (op_kind[build_index] == EL_FT_KIND_SWEEP
                   || op_kind[build_index] == EL_FT_KIND_WRITE));
    end
  end

  wire head_lookup = head_kind == EL_FTQ_LOOKUP;

  localparam [31:0] SEARCHES_WORD = EL_FT_KICK_SEARCHES - 1;
  localparam [EL_FT_SEARCH_W-1:0] SEARCH_LAST = SEARCHES_WORD[EL_FT_SEARCH_W-1:0];

  // A search that met a lock or gave way to the head runs again, up to the
  // search limit. One that found the insert's fingerprint does not.
  wire kick_again = (kick_blocked || kick_aborted) && !kick_collided
                    && op_searches[kick_op] != SEARCH_LAST;

  assign kick_start          = claim_valid_q && !claim_blocked && !kick_busy;
  assign kick_writes_done    = op_writes[kick_op] == 2'd0;
  assign kick_error          = op_error[kick_op];

  assign build_kind          = op_kind[build_op];
  assign build_status        = op_status[build_op];
  assign build_error         = op_error[build_op];
  assign build_read_error    = op_read_failed[build_op];
  assign build_tag           = op_tag[build_op];
  assign build_slot          = op_slot[build_op];
  assign build_fp            = op_fp[build_op];
  assign build_gen           = op_gen[build_op];
  assign build_lost          = op_lost[build_op];
  assign build_held          = op_held[build_op];
  assign build_hold          = op_hold[build_op];

  assign sweep_probe_request = sweep_active && op_phase[sweep_op] == EL_FT_PROBE;
  assign sweep_probe_fp      = op_fp[sweep_op];
  assign sweep_probe_slot    = op_slot[sweep_op];

  // ==========================================================================
  // Read data fields
  // ==========================================================================
  // The first stage routes the beat and compares it; the second stage
  // updates the operation. A phase changes only at the last beat of a read,
  // so the first stage reads it from the table, and only the beat count of a
  // beat still in the second stage is passed forward.
  reg             s2_valid_q;
  reg  [OP_W-1:0] s2_op_q;
  reg             s2_error_q;
  reg  [     2:0] s2_beat_q;
  reg             s2_sig_q;
  reg             s2_slot_q;
  reg             s2_block_q;
  reg             s2_key_q;
  reg             s2_hit_q;
  reg  [     1:0] s2_hit_entry_q;
  reg             s2_hit_written_q;
  reg             s2_hit_held_q;
  reg             s2_hit_gen_q;
  reg             s2_space_q;
  reg  [     1:0] s2_space_entry_q;
  reg             s2_expired_q;
  reg  [     1:0] s2_expired_entry_q;
  reg  [    63:0] s2_expired_word_q;
  reg             s2_key_low_equal_q;
  reg             s2_key_high_equal_q;
  reg  [  BW-1:0] s2_first_q;
  reg  [  BW-1:0] s2_second_q;
  reg             s2_may_create_q;
  reg  [     1:0] s2_kind_q;
  reg             s2_hold_q;

  wire            r_beat_forward = s2_valid_q && s2_op_q == r_op_q;

  assign r_phase = op_phase[r_op_q];
  assign r_beat  = op_beats[r_op_q] + {2'd0, r_beat_forward};
  assign r_fp    = op_fp[r_op_q];
  assign r_free  = op_free[r_op_q];
  assign r_hold  = op_hold[r_op_q];

  wire r_sig_beat = r_phase == EL_FT_SIG_SECOND || r_phase == EL_FT_SIG_WAIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= r_valid_q;
    end
  end

  always @(posedge clk) begin
    if (r_valid_q) begin
      s2_op_q             <= r_op_q;
      s2_error_q          <= r_error_q;
      s2_beat_q           <= r_beat;
      s2_sig_q            <= r_sig_beat;
      s2_slot_q           <= r_phase == EL_FT_SLOT_WAIT;
      s2_block_q          <= r_phase == EL_FT_BLOCK_WAIT;
      s2_key_q            <= r_phase == EL_FT_KEY_WAIT;
      s2_hit_q            <= r_hit;
      s2_hit_entry_q      <= r_hit_entry;
      s2_hit_written_q    <= r_hit_written;
      s2_hit_held_q       <= r_hit_held;
      s2_hit_gen_q        <= r_hit_gen;
      s2_space_q          <= r_space;
      s2_space_entry_q    <= r_space_entry;
      s2_expired_q        <= r_expired;
      s2_expired_entry_q  <= r_expired_entry;
      s2_expired_word_q   <= r_expired_word;
      s2_key_low_equal_q  <= r_key_low_equal;
      s2_key_high_equal_q <= r_key_high_equal;
      s2_first_q          <= first_bucket(r_op_q);
      s2_second_q         <= second_bucket(r_op_q);
      s2_may_create_q     <= op_create[r_op_q] || cfg_untracked == 2'd0;
      s2_kind_q           <= op_kind[r_op_q];
      s2_hold_q           <= op_hold[r_op_q];
    end
  end

  // A load gives its bucket back once its key read has returned, because it
  // may then wait for the age port, whose load waits for a miss entry that
  // only lookups behind this lock can free. Its pseudo-packet is looked up
  // again under locks of its own, so nothing depends on the lock meanwhile.
  assign unlock_valid = s2_valid_q && s2_key_q && (s2_beat_q == 3'd1);
  assign unlock_op    = s2_op_q;

  // an error on this beat or an earlier one of the operation
  wire               s2_failed = s2_error_q || op_error[s2_op_q];
  wire               s2_read_failed = s2_error_q || op_read_failed[s2_op_q];
  wire               s2_found = op_found[s2_op_q] || s2_hit_q;
  wire    [  BW-1:0] s2_bucket = s2_beat_q[0] ? s2_second_q : s2_first_q;

  // ==========================================================================
  // Operation updates
  // ==========================================================================
  wire               b_op_fire = axi_bvalid && !clear_active;
  wire               b_error = axi_bresp != 2'b00;
  wire    [OP_W-1:0] b_op = axi_btag;
  reg     [     1:0] writes_next                                            [0:OPS-1];
  reg                error_next                                             [0:OPS-1];
  reg     [ OPS-1:0] insert_failed;
  reg     [ OPS-1:0] insert_again;
  reg     [ OPS-1:0] read_failed_next;
  reg     [ OPS-1:0] clearing;
  reg     [ OPS-1:0] clear_failed_next;
  reg     [ OPS-1:0] clear_again;
  reg     [ OPS-1:0] answered_next;
  reg     [ OPS-1:0] ctx_failed_next;
  reg     [ OPS-1:0] writeback_failed;
  reg     [ OPS-1:0] writeback_again;
  reg     [ OPS-1:0] entry_failed;
  reg     [ OPS-1:0] entry_set_next;
  reg     [ OPS-1:0] writes_done;
  reg     [ OPS-1:0] writeback_final;
  reg     [ OPS-1:0] writeback_recorded;
  reg     [ OPS-1:0] lost_record;
  reg     [ OPS-1:0] lost_wait;
  reg     [ OPS-1:0] lost_remove;
  reg     [ OPS-1:0] lost_load;
  integer            count_index;
  integer            update_index;

  localparam [31:0] CLEAR_TRIES_WORD = EL_FT_CLEAR_TRIES;
  localparam [EL_FT_CLEAR_TRY_W-1:0] CLEAR_TRIES = CLEAR_TRIES_WORD[EL_FT_CLEAR_TRY_W-1:0];
  localparam [31:0] INSERT_LAST_WORD = EL_FT_INSERT_TRIES - 1;
  localparam [EL_FT_CLEAR_TRY_W-1:0] INSERT_LAST = INSERT_LAST_WORD[EL_FT_CLEAR_TRY_W-1:0];

  always @(*) begin
    for (count_index = 0; count_index < OPS; count_index = count_index + 1) begin
      writes_next[count_index] = op_writes[count_index]
          + {1'b0, aw_take[count_index]
                   || (kick_aw_taken && kick_op == count_index[OP_W-1:0])}
          - {1'b0, b_op_fire && b_op == count_index[OP_W-1:0]};
      error_next[count_index] = op_error[count_index]
          || (b_op_fire && b_error && b_op == count_index[OP_W-1:0])
          || (r_valid_q && r_error_q && r_op_q == count_index[OP_W-1:0]);
      read_failed_next[count_index] = op_read_failed[count_index]
          || (r_valid_q && r_error_q && r_op_q == count_index[OP_W-1:0]);
      insert_failed[count_index] = op_kind[count_index] == EL_FT_KIND_LOOKUP
          && op_status[count_index] == EL_LKS_NEW && error_next[count_index];
      insert_again[count_index] = insert_failed[count_index] && op_inserts[count_index] != INSERT_LAST;

      // The context write of a write-back is issued first, and responses of
      // one tag keep their order, so the first response of an attempt is
      // the context write's.
      answered_next[count_index] = op_answered[count_index]
          || (b_op_fire && b_op == count_index[OP_W-1:0]);
      ctx_failed_next[count_index] = op_ctx_failed[count_index]
          || (b_op_fire && b_error && b_op == count_index[OP_W-1:0] && !op_answered[count_index]
              && op_kind[count_index] == EL_FT_KIND_WRITE && !op_drop[count_index]);
      writeback_failed[count_index] = op_kind[count_index] == EL_FT_KIND_WRITE
          && !op_drop[count_index] && ctx_failed_next[count_index];
      writeback_again[count_index] = writeback_failed[count_index]
          && op_inserts[count_index] != INSERT_LAST;

      // An entry write of a write-back that failed after its context write
      // passed is written again alone.
      entry_failed[count_index] = op_kind[count_index] == EL_FT_KIND_WRITE
          && !op_drop[count_index] && op_clears[count_index] == {EL_FT_CLEAR_TRY_W{1'b0}}
          && !ctx_failed_next[count_index] && error_next[count_index];

      // The clearing write of a failed insert, and the entry write of a
      // write-back written alone, is the only write of its operation in
      // flight.
      clearing[count_index] = op_phase[count_index] == EL_FT_WRITE_WAIT
          && ((op_kind[count_index] == EL_FT_KIND_LOOKUP && op_status[count_index] == EL_LKS_FULL)
              || (op_kind[count_index] == EL_FT_KIND_WRITE
                  && op_clears[count_index] != {EL_FT_CLEAR_TRY_W{1'b0}}));
      clear_failed_next[count_index] = op_clear_failed[count_index]
          || (clearing[count_index] && b_op_fire && b_error && b_op == count_index[OP_W-1:0]);
      clear_again[count_index] = clearing[count_index] && clear_failed_next[count_index]
          && op_clears[count_index] != CLEAR_TRIES;

      // An OKAY after the context write's response of an attempt belongs to
      // an entry write with the written bit set.
      entry_set_next[count_index] = op_entry_set[count_index]
          || (b_op_fire && !b_error && b_op == count_index[OP_W-1:0] && op_answered[count_index]
              && op_kind[count_index] == EL_FT_KIND_WRITE && !op_drop[count_index]);

      // outcome of a write-back once its last write is answered
      writes_done[count_index] = op_phase[count_index] == EL_FT_WRITE_WAIT
          && writes_next[count_index] == 2'd0;
      writeback_final[count_index] = op_kind[count_index] == EL_FT_KIND_WRITE
          && !writeback_failed[count_index] && !entry_failed[count_index] && !clear_again[count_index];

      // Every attempt writes the same data, so the flow is in DRAM as written
      // once a context write and an entry write with the bit set have both
      // passed, in any order. Without a passed context write it is lost in
      // DRAM once a clearing write has passed, which is issued after every
      // other write of the operation has been answered.
      writeback_recorded[count_index] = op_drop[count_index] ? !clear_failed_next[count_index]
                                                             : entry_set_next[count_index];

      // Otherwise the entry in DRAM may say written over a context half that
      // the flow never wrote, or keep the generation and held bit of an
      // earlier write, so the slot is kept in the lost-slot table instead.
      // With the table full the entry is written again until a write passes
      // or a slot leaves the table.
      lost_record[count_index] = writes_done[count_index] && writeback_final[count_index]
          && !writeback_recorded[count_index] && lost_room;
      lost_wait[count_index] = writes_done[count_index] && writeback_final[count_index]
          && !writeback_recorded[count_index] && !lost_room;
      // An insert that passes writes the entry whole, over a slot that a
      // delete whose write failed may have left in the table.
      lost_remove[count_index] = writes_done[count_index]
          && ((writeback_final[count_index] && writeback_recorded[count_index])
              || ((op_kind[count_index] == EL_FT_KIND_DELETE || op_kind[count_index] == EL_FT_KIND_SWEEP)
                  && !error_next[count_index])
              || (op_kind[count_index] == EL_FT_KIND_LOOKUP && op_status[count_index] == EL_LKS_NEW
                  && !op_lost[count_index] && !error_next[count_index]));

      // A lost flow whose context holds segments is loaded through the age
      // port, so that el_tcp frees its segment list.
      lost_load[count_index] = writeback_final[count_index] && op_held[count_index]
          && (op_drop[count_index] || !writeback_recorded[count_index])
          && (writeback_recorded[count_index] || lost_room);
    end
  end

  // One operation at most ends in a cycle, at its last write response.
  assign lost_update_valid = |(lost_record | lost_remove);
  assign lost_update_record = |lost_record;
  assign lost_update_slot = op_slot[b_op];
  assign lost_update_gen = op_gen[b_op];
  assign lost_update_held = op_held[b_op];

  // slot of a lookup's hit or of the sweep's expired entry
  assign lost_query_slot = s2_sig_q ? {s2_bucket, s2_hit_entry_q} : {s2_first_q, s2_expired_entry_q};

  // A hold load takes the held bit of a lost slot from the lost-slot table.
  wire s2_hold_taken = s2_expired_word_q[EL_SIGE_VALID]
      && (lost_query_hit ? lost_query_held : s2_expired_word_q[EL_SIGE_HELD]);
  wire s2_taken = s2_hold_q ? s2_hold_taken : s2_expired_q;

  // Phases, write counts, errors and beat counts are control and reset;
  // the other fields are written before any phase reads them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (update_index = 0; update_index < OPS; update_index = update_index + 1) begin
        op_phase[update_index] <= EL_FT_FREE;
        op_writes[update_index] <= 2'd0;
        op_error[update_index] <= 1'b0;
        op_beats[update_index] <= 3'd0;
        op_clears[update_index] <= {EL_FT_CLEAR_TRY_W{1'b0}};
        op_inserts[update_index] <= {EL_FT_CLEAR_TRY_W{1'b0}};
        op_searches[update_index] <= {EL_FT_SEARCH_W{1'b0}};
      end
      op_retry        <= {OPS{1'b0}};
      op_clear_failed <= {OPS{1'b0}};
      op_read_failed  <= {OPS{1'b0}};
      op_answered     <= {OPS{1'b0}};
      op_ctx_failed   <= {OPS{1'b0}};
      op_drop         <= {OPS{1'b0}};
      op_lost         <= {OPS{1'b0}};
      op_entry_set    <= {OPS{1'b0}};
    end else begin
      // write responses and errors
      for (update_index = 0; update_index < OPS; update_index = update_index + 1) begin
        op_writes[update_index] <= writes_next[update_index];
        op_error[update_index] <= error_next[update_index];
        op_clear_failed[update_index] <= clear_failed_next[update_index];
        op_read_failed[update_index] <= read_failed_next[update_index];
        op_answered[update_index] <= answered_next[update_index];
        op_ctx_failed[update_index] <= ctx_failed_next[update_index];
        op_entry_set[update_index] <= entry_set_next[update_index];
        if (op_phase[update_index] == EL_FT_WRITE_WAIT && writes_next[update_index] == 2'd0) begin
          // A failed insert writes its slot and block again, because a write
          // error must not cost the frame. After the last attempt the entry
          // is cleared before FULL is answered, and a clear that fails is
          // written again up to its own attempt limit. A write-back whose
          // context write failed is written again in the same way. After
          // the last attempt its entry is written with the written bit
          // clear, because the context half may still hold the data of an
          // earlier flow, and the flow keeps its slot. A write-back that
          // could not record its flow either way leaves its slot in the
          // lost-slot table.
          if (insert_again[update_index] || writeback_again[update_index]) begin
            if (insert_again[update_index]) op_phase[update_index] <= EL_FT_INSERT_SLOT;
            else op_phase[update_index] <= EL_FT_CTX_WRITE;
            op_inserts[update_index]    <= op_inserts[update_index] + 1'b1;
            op_error[update_index]      <= 1'b0;
            op_answered[update_index]   <= 1'b0;
            op_ctx_failed[update_index] <= 1'b0;
          end else if (insert_failed[update_index] || writeback_failed[update_index]
                       || entry_failed[update_index] || clear_again[update_index]
                       || lost_wait[update_index]) begin
            op_phase[update_index]        <= EL_FT_BLOCK_WRITE;
            op_clear_failed[update_index] <= 1'b0;
            if (!lost_wait[update_index]) op_clears[update_index] <= op_clears[update_index] + 1'b1;
            if (writeback_failed[update_index]) op_drop[update_index] <= 1'b1;
          end else if (lost_load[update_index]) begin
            op_phase[update_index] <= EL_FT_KEY_READ;
          end else begin
            op_phase[update_index] <= EL_FT_RESPOND;
          end
        end
      end

      // allocation
      if (alloc_valid) begin
        op_beats[alloc_op] <= 3'd0;
        op_error[alloc_op] <= 1'b0;
        op_clears[alloc_op] <= {EL_FT_CLEAR_TRY_W{1'b0}};
        op_inserts[alloc_op] <= {EL_FT_CLEAR_TRY_W{1'b0}};
        op_searches[alloc_op] <= {EL_FT_SEARCH_W{1'b0}};
        op_clear_failed[alloc_op] <= 1'b0;
        op_read_failed[alloc_op] <= 1'b0;
        op_answered[alloc_op] <= 1'b0;
        op_ctx_failed[alloc_op] <= 1'b0;
        op_drop[alloc_op] <= 1'b0;
        op_lost[alloc_op] <= 1'b0;
        op_entry_set[alloc_op] <= 1'b0;
        if (head_ready && head_lookup) begin
          op_phase[alloc_op] <= EL_FT_SIG_FIRST;
        end else if (head_ready && head_kind == EL_FTQ_WRITE) begin
          op_phase[alloc_op] <= EL_FT_CTX_WRITE;
        end else begin
          op_phase[alloc_op] <= EL_FT_BLOCK_READ;
        end
      end

      // addresses issued
      for (update_index = 0; update_index < OPS; update_index = update_index + 1) begin
        if (ar_take[update_index]) begin
          // the second signature read keeps the count of the first
          if (op_phase[update_index] != EL_FT_SIG_SECOND) op_beats[update_index] <= 3'd0;
          case (op_phase[update_index])
            EL_FT_SIG_FIRST:  op_phase[update_index] <= EL_FT_SIG_SECOND;
            EL_FT_SIG_SECOND: op_phase[update_index] <= EL_FT_SIG_WAIT;
            EL_FT_SLOT_READ:  op_phase[update_index] <= EL_FT_SLOT_WAIT;
            EL_FT_KEY_READ:   op_phase[update_index] <= EL_FT_KEY_WAIT;
            default:          op_phase[update_index] <= EL_FT_BLOCK_WAIT;
          endcase
        end
        if (aw_take[update_index]) begin
          case (op_phase[update_index])
            EL_FT_INSERT_SLOT: op_phase[update_index] <= EL_FT_INSERT_SIG;
            EL_FT_CTX_WRITE: begin
              op_phase[update_index] <= op_error[update_index] ? EL_FT_WRITE_WAIT : EL_FT_BLOCK_WRITE;
            end
            default: op_phase[update_index] <= EL_FT_WRITE_WAIT;
          endcase
        end
      end

      // read data, second stage
      if (s2_valid_q) begin
        op_beats[s2_op_q] <= s2_beat_q + 3'd1;
        if (s2_sig_q && !op_found[s2_op_q] && s2_hit_q) begin
          op_lost[s2_op_q] <= !s2_hit_written_q || lost_query_hit;
        end
        if (s2_sig_q && s2_beat_q[0]) begin
          if (s2_failed || (!s2_found && !s2_may_create_q)) begin
            op_phase[s2_op_q] <= EL_FT_RESPOND;
          end else if (s2_found) begin
            op_phase[s2_op_q] <= EL_FT_SLOT_READ;
          end else if (op_space[s2_op_q] || s2_space_q) begin
            op_phase[s2_op_q] <= EL_FT_INSERT_SLOT;
          end else begin
            op_phase[s2_op_q] <= EL_FT_REFUSE_CHECK;
          end
        end
        if ((s2_slot_q && s2_beat_q == 3'd3) || (s2_key_q && s2_beat_q == 3'd1)) begin
          op_phase[s2_op_q] <= EL_FT_RESPOND;
        end
        if (s2_block_q) begin
          // A block that failed to read is never written back.
          if (s2_failed) begin
            op_phase[s2_op_q] <= EL_FT_RESPOND;
          end else if (s2_kind_q == EL_FT_KIND_DELETE) begin
            op_phase[s2_op_q] <= EL_FT_BLOCK_WRITE;
          end else if (s2_taken && s2_hold_q) begin
            op_phase[s2_op_q] <= EL_FT_KEY_READ;
          end else if (s2_taken) begin
            op_phase[s2_op_q] <= EL_FT_PROBE;
          end else begin
            op_phase[s2_op_q] <= EL_FT_RESPOND;
          end
        end
      end

      // probe answer
      // An on-chip flow is skipped and the block is read again for the
      // next expired entry, so one cached flow cannot shield its bucket.
      if (sweep_probe_answer) begin
        if (probe_hit && op_slot[sweep_op][1:0] == 2'd3) begin
          op_phase[sweep_op] <= EL_FT_RESPOND;
        end else if (probe_hit) begin
          op_phase[sweep_op] <= EL_FT_BLOCK_READ;
        end else if (op_held[sweep_op]) begin
          op_phase[sweep_op] <= EL_FT_KEY_READ;
        end else begin
          op_phase[sweep_op] <= EL_FT_BLOCK_WRITE;
        end
      end

      // remembered refusal, else a seat at the engine, else a refusal
      if (check_take) begin
        op_phase[check_wait_op] <= EL_FT_REFUSE_WAIT;
      end
      if (check_result_valid) begin
        op_phase[check_result_op] <= (check_result_refused || seats_full_q) ? EL_FT_RESPOND
                                                                            : EL_FT_KICK_WAIT;
      end

      // kick-out
      if (claim_start) begin
        op_phase[kick_pick_op] <= EL_FT_KICK_CLAIM;
      end
      if (kick_start) begin
        op_phase[kick_wait_op] <= EL_FT_KICK;
      end
      if (kick_finish) begin
        if (kick_found) begin
          op_phase[kick_op] <= EL_FT_INSERT_SLOT;
        end else if (kick_again) begin
          op_phase[kick_op]    <= EL_FT_KICK_WAIT;
          op_searches[kick_op] <= op_searches[kick_op] + 1'b1;
        end else begin
          op_phase[kick_op] <= EL_FT_RESPOND;
        end
      end

      // kick-out retry
      // A search that found no path only because another operation held a
      // bucket runs again once some operation has answered and released
      // its lock.
      if (build_done) begin
        op_retry <= {OPS{1'b0}};
      end
      if (kick_finish && kick_again && !build_done) begin
        op_retry[kick_op] <= 1'b1;
      end

      // response sent
      if (build_done) begin
        op_phase[build_op] <= EL_FT_FREE;
      end
    end
  end

  always @(posedge clk) begin
    // failed insert, or a lost flow to load
    for (update_index = 0; update_index < OPS; update_index = update_index + 1) begin
      if (op_phase[update_index] == EL_FT_WRITE_WAIT && writes_next[update_index] == 2'd0
          && insert_failed[update_index] && !insert_again[update_index]) begin
        op_status[update_index] <= EL_LKS_FULL;
      end
      if (op_phase[update_index] == EL_FT_WRITE_WAIT && writes_next[update_index] == 2'd0
          && !clear_again[update_index] && lost_load[update_index]) begin
        op_status[update_index] <= EL_FT_SWEEP_LOAD;
      end
    end

    // allocation
    if (alloc_valid) begin
      op_kind[alloc_op]     <= head_ready ? head_kind : EL_FT_KIND_SWEEP;
      op_hold[alloc_op]     <= !head_ready && sweep_hold;
      op_found[alloc_op]    <= 1'b0;
      op_space[alloc_op]    <= 1'b0;
      op_mismatch[alloc_op] <= 1'b0;
      op_status[alloc_op]   <= EL_FT_SWEEP_NONE;
      if (head_ready) begin
        // A delete by aging is counted like a flow aged off-chip.
        if (head_kind == EL_FTQ_DELETE && head_create) op_status[alloc_op] <= EL_FT_SWEEP_AGED;
        op_tag[alloc_op]    <= head_tag;
        op_fp[alloc_op]     <= head_fp;
        op_slot[alloc_op]   <= head_slot;
        op_create[alloc_op] <= head_create;
        op_age[alloc_op]    <= head_age;
        op_gen[alloc_op]    <= head_gen;
        op_held[alloc_op]   <= head_held;
      end else begin
        op_create[alloc_op] <= 1'b0;
        op_free[alloc_op]   <= sweep_from;
      end
    end

    // read data, second stage
    if (s2_valid_q) begin
      if (s2_sig_q) begin
        if (!op_found[s2_op_q] && s2_hit_q) begin
          op_found[s2_op_q] <= 1'b1;
          op_slot[s2_op_q]  <= {s2_bucket, s2_hit_entry_q};
          op_gen[s2_op_q]   <= lost_query_hit ? lost_query_gen : s2_hit_gen_q;
          op_held[s2_op_q]  <= lost_query_hit ? lost_query_held : s2_hit_held_q;
        end
        if (!op_space[s2_op_q] && s2_space_q) begin
          op_space[s2_op_q] <= 1'b1;
          op_free[s2_op_q]  <= {s2_beat_q[0], s2_space_entry_q};
        end
        if (s2_beat_q[0]) begin
          // a found flow is decided by its slot read
          if (s2_failed) begin
            op_status[s2_op_q] <= EL_LKS_FULL;
          end else if (!s2_found && !s2_may_create_q) begin
            op_status[s2_op_q] <= EL_LKS_ABSENT;
          end else if (!s2_found && op_space[s2_op_q]) begin
            op_slot[s2_op_q] <= {
              (op_free[s2_op_q][2] ? s2_second_q : s2_first_q), op_free[s2_op_q][1:0]
            };
            op_status[s2_op_q] <= EL_LKS_NEW;
          end else if (!s2_found && s2_space_q) begin
            op_slot[s2_op_q]   <= {s2_bucket, s2_space_entry_q};
            op_status[s2_op_q] <= EL_LKS_NEW;
          end
        end
      end
      if (s2_slot_q) begin
        if ((s2_beat_q == 3'd0 && !s2_key_low_equal_q) || (s2_beat_q == 3'd1 && !s2_key_high_equal_q)) begin
          op_mismatch[s2_op_q] <= 1'b1;
        end
        // A flow whose entry says that its context half was not written
        // lost its state, and is answered NEW in its slot.
        if (s2_beat_q == 3'd3) begin
          op_status[s2_op_q] <= (op_mismatch[s2_op_q] || s2_failed) ? EL_LKS_FULL
                              : op_lost[s2_op_q] ? EL_LKS_NEW : EL_LKS_HIT;
        end
      end
      if (s2_block_q && s2_kind_q == EL_FT_KIND_SWEEP && !s2_failed && s2_taken) begin
        op_slot[s2_op_q] <= {s2_first_q, s2_expired_entry_q};
        op_fp[s2_op_q]   <= s2_expired_word_q[EL_SIGE_FP_LSB+:EL_FP_W];
        op_gen[s2_op_q]  <= s2_expired_word_q[EL_SIGE_GEN_LSB];
        // a lost slot is loaded, so that el_tcp closes the lost flow
        op_held[s2_op_q] <= s2_expired_word_q[EL_SIGE_HELD] || lost_query_hit;
        // a hold load sends no probe
        if (s2_hold_q) op_status[s2_op_q] <= EL_FT_SWEEP_LOAD;
      end
      if (s2_key_q && s2_beat_q == 3'd1 && s2_read_failed) begin
        op_status[s2_op_q] <= EL_FT_SWEEP_NONE;
      end
    end

    // probe answer
    if (sweep_probe_answer) begin
      if (probe_hit && op_slot[sweep_op][1:0] != 2'd3) begin
        op_free[sweep_op] <= {1'b0, op_slot[sweep_op][1:0]} + 3'd1;
      end else if (!probe_hit) begin
        op_status[sweep_op] <= op_held[sweep_op] ? EL_FT_SWEEP_LOAD : EL_FT_SWEEP_AGED;
      end
    end

    // remembered refusal or no free seat
    if (check_result_valid && (check_result_refused || seats_full_q)) begin
      op_status[check_result_op] <= EL_LKS_FULL;
    end

    // kick-out
    if (kick_finish && kick_found) begin
      op_slot[kick_op]   <= kick_slot;
      op_status[kick_op] <= EL_LKS_NEW;
    end else if (kick_finish && !kick_again) begin
      op_status[kick_op] <= EL_LKS_FULL;
    end
  end

endmodule
