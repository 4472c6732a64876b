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

    // end of a sweep step
    input wire       done_valid,
    input wire [1:0] done_status,
    input wire       done_error,
    input wire [1:0] done_entry,

    // hold loads of the flow cache
    input  wire                 fc_hold_valid,
    output wire                 fc_hold_ready,
    input  wire [EL_SLOT_W-1:0] fc_hold_slot,
    input  wire                 fc_hold_dir,
    input  wire [ EL_AUX_W-1:0] fc_hold_aux,
    output wire                 hold_active,
    output wire [          1:0] hold_entry,
    output wire                 hold_idle,

    // pseudo-packet fields of a hold load
    input  wire                 fc_age_valid,
    output wire                 fc_age_hold,
    output wire                 fc_age_dir,
    output wire [ EL_AUX_W-1:0] fc_age_aux,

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
  reg     [          4:0] age_shift_q;
  reg     [          7:0] age_limit_q;
  reg     [          7:0] age_now_q;
  reg     [          4:0] shift_next;
  integer                 bit_index;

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
  reg  [     7:0] age_last_q;
  reg  [     7:0] pass_epochs_q;
  reg  [  BW-1:0] sweep_bucket_q;
  wire [  BW-1:0] pass_progress = sweep_bucket_q >> PACE_SHIFT;
  wire            sweep_behind = pass_progress < {{(BW - 8) {1'b0}}, pass_epochs_q};
  wire            epoch_step = age_now_q != age_last_q;
  reg             hold_active_q;
  wire            pass_end = done_valid && !hold_active_q && sweep_bucket_q == BUCKET_MASK;

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  reg  [    15:0] sweep_timer_q;
  reg             sweep_due_q;
  reg             sweep_active_q;
  reg  [EL_FT_OP_W-1:0] sweep_op_q;
  reg  [     2:0] sweep_from_q;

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
  // as an ordinary lookup. It goes ahead of aging steps and SWEEP_RATE.
  reg                 hold_busy_q;
  reg [EL_SLOT_W-1:0] hold_slot_q;
  reg                 hold_dir_q;
  reg [ EL_AUX_W-1:0] hold_aux_q;
  reg                 age_hold_q;
  reg                 age_dir_q;
  reg [ EL_AUX_W-1:0] age_aux_q;

  wire hold_wait = hold_busy_q && !hold_active_q;
  wire step_free = !sweep_active_q && alloc_any && !head_ready && !lock_busy;
  wire hold_alloc = table_ready && !quiesce && hold_wait && step_free;
  wire age_alloc = sweep_on && (sweep_due_q || sweep_behind) && !hold_wait && step_free;
  wire done_load = done_valid && done_status == EL_FT_SWEEP_LOAD && !done_error;

  assign sweep_alloc = hold_alloc || age_alloc;
  assign fc_hold_ready = !hold_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_busy_q   <= 1'b0;
      hold_active_q <= 1'b0;
      age_hold_q    <= 1'b0;
    end else begin
      if (fc_hold_valid && !hold_busy_q) begin
        hold_busy_q <= 1'b1;
      end else if (done_valid && hold_active_q) begin
        hold_busy_q <= 1'b0;
      end
      if (hold_alloc) begin
        hold_active_q <= 1'b1;
      end else if (done_valid) begin
        hold_active_q <= 1'b0;
      end
      if (done_load) age_hold_q <= hold_active_q;
    end
  end

  always @(posedge clk) begin
    if (fc_hold_valid && !hold_busy_q) begin
      hold_slot_q <= fc_hold_slot;
      hold_dir_q  <= fc_hold_dir;
      hold_aux_q  <= fc_hold_aux;
    end
    if (done_load) begin
      age_dir_q <= hold_dir_q;
      age_aux_q <= hold_aux_q;
    end
  end

  assign hold_active = hold_active_q;
  assign hold_entry  = hold_slot_q[1:0];
  assign hold_idle   = !hold_busy_q && !(fc_age_valid && age_hold_q);
  assign fc_age_hold = age_hold_q;
  assign fc_age_dir  = age_dir_q;
  assign fc_age_aux  = age_aux_q;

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
      if (sweep_alloc) begin
        sweep_active_q <= 1'b1;
        sweep_op_q     <= alloc_op;
      end else if (done_valid) begin
        sweep_active_q <= 1'b0;
        // a hold load leaves the aging position alone
        if (!hold_active_q && done_resume) begin
          sweep_from_q <= {1'b0, done_entry} + 3'd1;
        end else if (!hold_active_q) begin
          sweep_from_q   <= 3'd0;
          sweep_bucket_q <= (sweep_bucket_q + BUCKET_ONE) & BUCKET_MASK;
        end
      end
    end
  end

  assign sweep_bucket = hold_wait ? hold_slot_q[EL_SLOT_W-1:2] & BUCKET_MASK : sweep_bucket_q;
  assign sweep_from   = hold_wait ? {1'b0, hold_slot_q[1:0]} : sweep_from_q;
  assign sweep_active = sweep_active_q;
  assign sweep_op     = sweep_op_q;

  // ==========================================================================
  // Probe port
  // ==========================================================================
  reg  [          1:0] probe_state_q;
  reg                  probe_kick_q;
  reg  [  EL_FP_W-1:0] probe_fp_q;
  reg  [EL_SLOT_W-1:0] probe_slot_q;
  wire                 sweep_probe_port = sweep_probe_request && !hold_active_q;
  wire                 probe_start = probe_state_q == EL_FT_PROBE_IDLE
                                     && (kick_probe_request || sweep_probe_port);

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

  assign kick_probe_taken   = probe_state_q == EL_FT_PROBE_IDLE && kick_probe_request;
  assign sweep_probe_answer = (probe_state_q == EL_FT_PROBE_WAIT && fc_probe_rvalid && !probe_kick_q)
                              || (sweep_probe_request && hold_active_q);
  assign sweep_probe_hit    = fc_probe_hit && !hold_active_q;
  assign kick_probe_answer  = probe_state_q == EL_FT_PROBE_WAIT && fc_probe_rvalid && probe_kick_q;
  assign probe_idle         = probe_state_q == EL_FT_PROBE_IDLE;

  assign fc_probe_valid = probe_state_q == EL_FT_PROBE_SEND;
  assign fc_probe_fp    = probe_fp_q;
  assign fc_probe_slot  = probe_slot_q;

endmodule
