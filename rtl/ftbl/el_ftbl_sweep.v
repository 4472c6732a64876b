// ============================================================================
// el_ftbl_sweep.v : aging epochs, sweep scheduler and probe port
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_sweep #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    input wire [EL_TIME_W-1:0] cfg_idle_timeout,
    input wire [         15:0] cfg_sweep_rate,
    input wire [EL_TIME_W-1:0] now,
    input wire                 table_ready,
    input wire                 quiesce,

    // aging epochs
    output wire [4:0] age_shift,
    output wire [7:0] age_now,
    output wire [7:0] age_limit,

    // operation slot for a sweep step
    input  wire                   alloc_any,
    input  wire                   head_ready,
    input  wire [ EL_FT_OP_W-1:0] alloc_op,
    input  wire                   lock_busy,
    output wire                   sweep_alloc,
    output wire [EL_BUCKET_W-1:0] sweep_bucket,
    output wire [            2:0] sweep_from,
    output wire                   sweep_active,
    output wire [ EL_FT_OP_W-1:0] sweep_op,

    // end of a sweep step or hold load
    input wire                  done_valid,
    input wire                  done_hold,
    input wire [EL_FT_OP_W-1:0] done_op,
    input wire [           1:0] done_status,
    input wire                  done_error,
    input wire [           1:0] done_entry,

    // hold loads of the flow cache
    input  wire                 fc_hold_valid,
    output wire                 fc_hold_ready,
    input  wire [EL_SLOT_W-1:0] fc_hold_slot,
    input  wire                 fc_hold_dir,
    input  wire [ EL_AUX_W-1:0] fc_hold_aux,
    output wire                 sweep_hold,
    output wire                 hold_idle,

    // pseudo-packet fields of a hold load
    input  wire                age_start,
    input  wire                fc_age_valid,
    output wire                fc_age_hold,
    output wire                fc_age_dir,
    output wire [EL_AUX_W-1:0] fc_age_aux,

    // probe requests
    input  wire                 sweep_probe_request,
    input  wire [  EL_FP_W-1:0] sweep_probe_fp,
    input  wire [EL_SLOT_W-1:0] sweep_probe_slot,
    output wire                 sweep_probe_answer,
    output wire                 sweep_probe_hit,
    input  wire                 kick_probe_request,
    input  wire [  EL_FP_W-1:0] kick_probe_fp,
    input  wire [EL_SLOT_W-1:0] kick_probe_slot,
    output wire                 kick_probe_taken,
    output wire                 kick_probe_answer,
    output wire                 probe_idle,

    // probe port of the flow cache
    output wire                 fc_probe_valid,
    input  wire                 fc_probe_ready,
    output wire [  EL_FP_W-1:0] fc_probe_fp,
    output wire [EL_SLOT_W-1:0] fc_probe_slot,
    input  wire                 fc_probe_rvalid,
    input  wire                 fc_probe_hit
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer BW = EL_BUCKET_W;
  localparam [BW-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  localparam [BW-1:0] BUCKET_ONE = 1;
  localparam integer PACE_SHIFT = FLOWS_LOG2 - 1 - EL_FT_PASS_EPOCHS_LOG2;

  // ==========================================================================
  // Aging epochs
  // ==========================================================================
  reg     [4:0] age_shift_q;
  reg     [7:0] age_limit_q;
  reg     [7:0] age_now_q;
  reg     [4:0] shift_next;
  integer       bit_index;

  always @(*) begin
    shift_next = 5'd0;
    for (bit_index = 7; bit_index < EL_TIME_W; bit_index = bit_index + 1) begin
      if (cfg_idle_timeout[bit_index]) begin
        shift_next = bit_index[4:0] - 5'd6;
      end
    end
  end

  // an epoch is the low byte of a shifted time
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_TIME_W-1:0] limit_full = cfg_idle_timeout >> age_shift_q;
  wire [EL_TIME_W-1:0] now_full = now >> age_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_shift_q <= 5'd0;
      age_limit_q <= 8'd0;
      age_now_q   <= 8'd0;
    end else begin
      age_shift_q <= shift_next;
      age_limit_q <= limit_full[7:0];
      age_now_q   <= now_full[7:0];
    end
  end

  assign age_shift = age_shift_q;
  assign age_now   = age_now_q;
  assign age_limit = age_limit_q;

  // ==========================================================================
  // Pass pace
  // ==========================================================================
  // A pass that has used more of its 32 epochs than it has covered buckets
  // steps without waiting for SWEEP_RATE. Consecutive visits of a bucket are
  // then at most 64 epochs apart, so an age gap past the limit of 127 is seen
  // before it wraps.
  reg [7:0] age_last_q;
  reg [7:0] pass_epochs_q;
  reg [BW-1:0] sweep_bucket_q;
  wire [BW-1:0] pass_progress = sweep_bucket_q >> PACE_SHIFT;
  wire sweep_behind = pass_progress < {{(BW - 8) {1'b0}}, pass_epochs_q};
  wire epoch_step = age_now_q != age_last_q;
  wire age_done = done_valid && !done_hold;
  wire pass_end = age_done && sweep_bucket_q == BUCKET_MASK;

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  reg [15:0] sweep_timer_q;
  reg sweep_due_q;
  reg sweep_active_q;
  reg [EL_FT_OP_W-1:0] sweep_op_q;
  reg [2:0] sweep_from_q;

  // A quiesce allocates no further step and keeps the bucket and entry, so
  // the step in flight completes and the next resumes after it.
  wire sweep_on = table_ready && cfg_sweep_rate != 16'd0 && !quiesce;
  wire done_resume = (done_status == EL_FT_SWEEP_AGED || done_status == EL_FT_SWEEP_LOAD)
                     && !done_error && done_entry != 2'd3;

  // ==========================================================================
  // Hold loads
  // ==========================================================================
  // A hold load is a step of its own on the slot's bucket. It reads the
  // block under the bucket's lock and loads the flow if its entry is valid
  // and held, without the probe, as the flow cache treats the pseudo-packet
  // as an ordinary lookup. Up to LOADS of them are in flight, each in an
  // operation of its own, beside one aging step.
  localparam integer LOADS = EL_FT_HOLD_LOADS;
  localparam integer LOAD_W = EL_FT_HOLD_LOAD_W;

  reg     [     LOADS-1:0] load_busy_q;
  reg     [     LOADS-1:0] load_active_q;
  reg     [ EL_SLOT_W-1:0] load_slot_q   [0:LOADS-1];
  reg                      load_dir_q    [0:LOADS-1];
  reg     [  EL_AUX_W-1:0] load_aux_q    [0:LOADS-1];
  reg     [EL_FT_OP_W-1:0] load_op_q     [0:LOADS-1];
  reg                      age_hold_q;
  reg                      age_dir_q;
  reg     [  EL_AUX_W-1:0] age_aux_q;

  // lowest free load
  reg                      load_free_any;
  reg     [    LOAD_W-1:0] load_free;
  integer                  free_index;

  always @(*) begin
    load_free_any = 1'b0;
    load_free     = {LOAD_W{1'b0}};
    for (free_index = LOADS - 1; free_index >= 0; free_index = free_index - 1) begin
      if (!load_busy_q[free_index]) begin
        load_free_any = 1'b1;
        load_free     = free_index[LOAD_W-1:0];
      end
    end
  end

  wire load_take = fc_hold_valid && load_free_any;
  assign fc_hold_ready = load_free_any;

  // the load whose operation answered
  reg     [LOADS-1:0] load_done;
  reg     [LOADS-1:0] load_answer;
  integer             done_index;

  always @(*) begin
    for (done_index = 0; done_index < LOADS; done_index = done_index + 1) begin
      load_answer[done_index] = load_active_q[done_index] && load_op_q[done_index] == done_op;
      load_done[done_index]   = done_valid && done_hold && load_answer[done_index];
    end
  end

  reg                    answer_dir;
  reg     [EL_AUX_W-1:0] answer_aux;
  integer                answer_index;

  always @(*) begin
    answer_dir = 1'b0;
    answer_aux = {EL_AUX_W{1'b0}};
    for (answer_index = 0; answer_index < LOADS; answer_index = answer_index + 1) begin
      if (load_answer[answer_index]) begin
        answer_dir = load_dir_q[answer_index];
        answer_aux = load_aux_q[answer_index];
      end
    end
  end

  // ==========================================================================
  // Step pick
  // ==========================================================================
  // The waiting hold loads and the aging step take turns, round robin, so a
  // load whose bucket is locked holds up neither the others nor the aging
  // pace. The pick and its bucket are registered a cycle ahead of the lock
  // compare. Candidate LOADS is the aging step, which is offered directly
  // while nothing is picked, so that without hold loads it steps as soon as
  // it is due.
  localparam integer CANDIDATES = LOADS + 1;
  localparam [LOAD_W:0] AGE_PICK = LOADS[LOAD_W:0];

  reg pick_valid_q;
  reg [LOAD_W:0] pick_q;
  reg [BW-1:0] pick_bucket_q;
  reg [2:0] pick_from_q;

  wire pick_age = pick_q == AGE_PICK;
  wire offer_age = !pick_valid_q || pick_age;
  wire age_request = sweep_on && (sweep_due_q || sweep_behind) && !sweep_active_q;
  wire step_free = table_ready && !quiesce && alloc_any && !head_ready && !lock_busy;
  wire hold_alloc = pick_valid_q && !pick_age && step_free;
  wire age_alloc = offer_age && age_request && step_free;

  wire [LOADS-1:0] load_waiting = load_busy_q & ~load_active_q;
  wire [LOADS-1:0] load_started = {{(LOADS - 1) {1'b0}}, hold_alloc} << pick_q[LOAD_W-1:0];
  wire [CANDIDATES-1:0] candidate = {age_request && !age_alloc, load_waiting & ~load_started};

  // first candidate after the current pick, the current one last
  reg next_valid;
  reg [LOAD_W:0] next_pick;
  reg [LOAD_W:0] next_index;
  integer turn;

  always @(*) begin
    next_valid = 1'b0;
    next_pick  = {(LOAD_W + 1) {1'b0}};
    next_index = pick_q;
    for (turn = 0; turn < CANDIDATES; turn = turn + 1) begin
      next_index = (next_index == AGE_PICK) ? {(LOAD_W + 1) {1'b0}} : next_index + 1'b1;
      if (candidate[next_index] && !next_valid) begin
        next_valid = 1'b1;
        next_pick  = next_index;
      end
    end
  end

  wire [EL_SLOT_W-1:0] next_slot = load_slot_q[next_pick[LOAD_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q       <= AGE_PICK;
    end else begin
      pick_valid_q <= next_valid;
      if (next_valid) pick_q <= next_pick;
    end
  end

  always @(posedge clk) begin
    pick_bucket_q <= (next_pick == AGE_PICK) ? sweep_bucket_q
                                             : next_slot[EL_SLOT_W-1:2] & BUCKET_MASK;
    pick_from_q <= (next_pick == AGE_PICK) ? sweep_from_q : {1'b0, next_slot[1:0]};
  end

  assign sweep_alloc  = hold_alloc || age_alloc;
  assign sweep_hold   = !offer_age;
  assign sweep_bucket = pick_valid_q ? pick_bucket_q : sweep_bucket_q;
  assign sweep_from   = pick_valid_q ? pick_from_q : sweep_from_q;

  // ==========================================================================
  // Load table
  // ==========================================================================
  integer load_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_busy_q   <= {LOADS{1'b0}};
      load_active_q <= {LOADS{1'b0}};
      age_hold_q    <= 1'b0;
    end else begin
      for (load_index = 0; load_index < LOADS; load_index = load_index + 1) begin
        if (load_done[load_index]) begin
          load_busy_q[load_index]   <= 1'b0;
          load_active_q[load_index] <= 1'b0;
        end
      end
      if (load_take) load_busy_q[load_free] <= 1'b1;
      if (hold_alloc) load_active_q[pick_q[LOAD_W-1:0]] <= 1'b1;
      // every load on the age port sets the mark, AGE_LOAD or HOLD_TMO
      if (age_start) age_hold_q <= done_hold;
    end
  end

  always @(posedge clk) begin
    if (load_take) begin
      load_slot_q[load_free] <= fc_hold_slot;
      load_dir_q[load_free]  <= fc_hold_dir;
      load_aux_q[load_free]  <= fc_hold_aux;
    end
    if (hold_alloc) load_op_q[pick_q[LOAD_W-1:0]] <= alloc_op;
    if (age_start) begin
      age_dir_q <= answer_dir;
      age_aux_q <= answer_aux;
    end
  end

  assign hold_idle   = !(|load_busy_q) && !(fc_age_valid && age_hold_q);
  assign fc_age_hold = age_hold_q;
  assign fc_age_dir  = age_dir_q;
  assign fc_age_aux  = age_aux_q;

  // ==========================================================================
  // Aging position
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_last_q     <= 8'd0;
      pass_epochs_q  <= 8'd0;
      sweep_bucket_q <= {BW{1'b0}};
      sweep_from_q   <= 3'd0;
      sweep_timer_q  <= 16'd0;
      sweep_due_q    <= 1'b0;
      sweep_active_q <= 1'b0;
      sweep_op_q     <= {EL_FT_OP_W{1'b0}};
    end else begin
      age_last_q <= age_now_q;
      if (pass_end) begin
        pass_epochs_q <= 8'd0;
      end else if (epoch_step && pass_epochs_q != 8'hFF) begin
        pass_epochs_q <= pass_epochs_q + 8'd1;
      end

      if (!sweep_on || age_alloc) begin
        sweep_timer_q <= cfg_sweep_rate;
        sweep_due_q   <= 1'b0;
      end else if (sweep_timer_q != 16'd0) begin
        sweep_timer_q <= sweep_timer_q - 16'd1;
      end else begin
        sweep_due_q <= 1'b1;
      end

      // One entry is removed or loaded per step; the next step resumes in the
      // same bucket after it, so every expired entry is handled in one pass.
      if (age_alloc) begin
        sweep_active_q <= 1'b1;
        sweep_op_q     <= alloc_op;
      end else if (age_done) begin
        sweep_active_q <= 1'b0;
        if (done_resume) begin
          sweep_from_q <= {1'b0, done_entry} + 3'd1;
        end else begin
          sweep_from_q   <= 3'd0;
          sweep_bucket_q <= (sweep_bucket_q + BUCKET_ONE) & BUCKET_MASK;
        end
      end
    end
  end

  assign sweep_active = sweep_active_q;
  assign sweep_op     = sweep_op_q;

  // ==========================================================================
  // Probe port
  // ==========================================================================
  reg [1:0] probe_state_q;
  reg probe_kick_q;
  reg [EL_FP_W-1:0] probe_fp_q;
  reg [EL_SLOT_W-1:0] probe_slot_q;
  wire                 probe_start = probe_state_q == EL_FT_PROBE_IDLE
                                     && (kick_probe_request || sweep_probe_request);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_kick_q <= 1'b0;
    end else if (probe_start) begin
      probe_kick_q <= kick_probe_request;
    end
  end

  always @(posedge clk) begin
    if (probe_start) begin
      probe_fp_q   <= kick_probe_request ? kick_probe_fp : sweep_probe_fp;
      probe_slot_q <= kick_probe_request ? kick_probe_slot : sweep_probe_slot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_state_q <= EL_FT_PROBE_IDLE;
    end else begin
      case (probe_state_q)
        EL_FT_PROBE_IDLE: if (probe_start) probe_state_q <= EL_FT_PROBE_SEND;
        EL_FT_PROBE_SEND: if (fc_probe_ready) probe_state_q <= EL_FT_PROBE_WAIT;
        default:          if (fc_probe_rvalid) probe_state_q <= EL_FT_PROBE_IDLE;
      endcase
    end
  end

  assign kick_probe_taken = probe_state_q == EL_FT_PROBE_IDLE && kick_probe_request;
  assign sweep_probe_answer = probe_state_q == EL_FT_PROBE_WAIT && fc_probe_rvalid && !probe_kick_q;
  assign sweep_probe_hit = fc_probe_hit;
  assign kick_probe_answer = probe_state_q == EL_FT_PROBE_WAIT && fc_probe_rvalid && probe_kick_q;
  assign probe_idle = probe_state_q == EL_FT_PROBE_IDLE;

  assign fc_probe_valid = probe_state_q == EL_FT_PROBE_SEND;
  assign fc_probe_fp = probe_fp_q;
  assign fc_probe_slot = probe_slot_q;

endmodule
