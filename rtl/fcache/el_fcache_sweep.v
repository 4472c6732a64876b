// ============================================================================
// el_fcache_sweep.v : resident sweep and timer pseudo-packets
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_sweep #(
    parameter integer WAY_W   = EL_FC_WAY_W,
    parameter integer SET_W   = EL_CACHE_SET_W,
    parameter integer FP_W    = EL_FP_W,
    parameter integer FLOW_W  = SET_W + WAY_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer SLOT_W   = EL_SLOT_W,
    // derived, never set by an instance
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer FCR_W   = EL_FCR_W + (FLOW_W - EL_FLOW_W) + (FP_HI_W - EL_FC_FP_HI_W)
) (
    input wire clk,
    input wire rst_n,

    input wire [EL_TIME_W-1:0] cfg_hold_timeout,
    input wire [EL_TIME_W-1:0] cfg_idle_timeout,
    input wire [         15:0] cfg_sweep_rate,
    input wire [EL_TIME_W-1:0] now,
    input wire                 quiesce,

    // sweep steps into the pipeline
    output reg               step_valid,
    input  wire              step_ready,
    output reg  [FLOW_W-1:0] step_flow,

    // context read back by the context store
    input wire                read_valid,
    input wire [  FLOW_W-1:0] read_flow,
    input wire [ FP_HI_W-1:0] read_fp,
    // the sweep reads the flag, TCP, lowest held, last-seen and slot fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [EL_CTX_W-1:0] read_ctx,
    /* verilator lint_on UNUSEDSIGNAL */

    // context of an evicted way, read back by the context store
    input wire                evict_valid,
    input wire [VICTIM_W-1:0] evict_victim,

    // timer pseudo-packets
    output wire             timer_valid,
    input  wire             timer_ready,
    output wire [FCR_W-1:0] timer_data,

    // hold timer of an evicted way, or a swept way that holds nothing
    output wire                off_valid,
    output wire                off_evict,
    output wire [VICTIM_W-1:0] off_victim,
    output wire                off_hold,
    output wire [  SLOT_W-1:0] off_slot,
    output wire [EL_FCE_W-1:0] off_word,

    output wire idle
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer FLOWS = 1 << FLOW_W;

  // Fields move by the width difference from the include file
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;

  localparam integer FCR_FP_LSB = EL_FCR_FP_LSB + FLOW_SHIFT;
  localparam integer FCR_PTYPE_LSB = EL_FCR_PTYPE_LSB + FLOW_SHIFT + FP_HI_SHIFT;
  localparam integer FCR_DIR_LSB = EL_FCR_DIR_LSB + FLOW_SHIFT + FP_HI_SHIFT;
  localparam integer FCR_AUX_LSB = EL_FCR_AUX_LSB + FLOW_SHIFT + FP_HI_SHIFT;

  localparam integer CREDIT_W = 6;

  // ==========================================================================
  // Watch invalidation after reset
  // ==========================================================================
  reg [FLOW_W:0] init_count;
  wire init_busy = !init_count[FLOW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {(FLOW_W + 1) {1'b0}};
    end else if (init_busy) begin
      init_count <= init_count + 1'b1;
    end
  end

  // ==========================================================================
  // Step generator
  // ==========================================================================
  // The hold timers set the slowest pace, so SWEEP_RATE 0 or a large value
  // still visits every entry at EL_FC_HOLD_PACE. A step is due every
  // step_pace + 2 cycles. The credit counts the cycles of the pace less the
  // steps taken, so steps that waited for the issue stage are made up by the
  // next ones, which follow two cycles apart, up to EL_FC_SWEEP_CATCHUP
  // cycles of credit. A quiesce holds the cursor and the credit and lets an
  // offered step issue.
  reg [CREDIT_W-1:0] step_pace;
  reg                aging_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pace <= EL_FC_HOLD_PACE[CREDIT_W-1:0];
      aging_on  <= 1'b0;
    end else begin
      step_pace <= ((cfg_sweep_rate != 16'd0) && (cfg_sweep_rate < EL_FC_HOLD_PACE)) ?
          cfg_sweep_rate[CREDIT_W-1:0] : EL_FC_HOLD_PACE[CREDIT_W-1:0];
      aging_on <= cfg_sweep_rate != 16'd0;
    end
  end

  // step_pace is at most EL_FC_HOLD_PACE, so the interval fits the credit
  reg  [CREDIT_W-1:0] step_credit;
  wire [CREDIT_W-1:0] step_interval = step_pace + 6'd2;
  wire                step_take = step_valid && step_ready;
  wire                credit_run = !init_busy && !quiesce;
  wire [CREDIT_W-1:0] credit_add = step_credit +
      {{(CREDIT_W - 1) {1'b0}}, credit_run && (step_credit < EL_FC_SWEEP_CATCHUP[CREDIT_W-1:0])};
  // a SWEEP_RATE change may lengthen the interval of an offered step
  wire [CREDIT_W-1:0] credit_next = !step_take ? credit_add :
      (credit_add > step_interval) ? credit_add - step_interval : {CREDIT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid  <= 1'b0;
      step_flow   <= {FLOW_W{1'b0}};
      step_credit <= {CREDIT_W{1'b0}};
    end else begin
      step_credit <= credit_next;
      if (step_valid) begin
        if (step_ready) begin
          step_valid <= 1'b0;
          step_flow  <= step_flow + 1'b1;
        end
      end else if (credit_run && (credit_next >= step_interval)) begin
        step_valid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Watch read
  // ==========================================================================
  wire [EL_FCH_W-1:0] watch_rdata;
  reg                 eval_valid;
  reg                 eval_evict;
  reg  [VICTIM_W-1:0] eval_victim;
  reg  [  FLOW_W-1:0] eval_flow;
  reg  [ FP_HI_W-1:0] eval_fp;
  reg  [         7:0] eval_flags;
  reg  [         3:0] eval_held0;
  reg  [         3:0] eval_held1;
  reg  [        31:0] eval_low0;
  reg  [        31:0] eval_low1;
  reg  [        31:0] eval_seen;
  reg  [  SLOT_W-1:0] eval_slot;

  reg                 watch_we;
  reg  [  FLOW_W-1:0] watch_waddr;
  reg  [EL_FCH_W-1:0] watch_wdata;

  el_ram_1r1w #(
      .WIDTH(EL_FCH_W),
      .DEPTH(FLOWS)
  ) u_watch (
      .clk  (clk),
      .re   (read_valid || evict_valid),
      .raddr(read_flow),
      .rdata(watch_rdata),
      .we   (init_busy || watch_we),
      .waddr(init_busy ? init_count[FLOW_W-1:0] : watch_waddr),
      .wdata(init_busy ? {EL_FCH_W{1'b0}} : watch_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid <= 1'b0;
      eval_evict <= 1'b0;
    end else begin
      eval_valid <= read_valid || evict_valid;
      eval_evict <= evict_valid;
    end
  end

  always @(posedge clk) begin
    eval_flow  <= read_flow;
    eval_victim <= evict_victim;
    eval_fp    <= read_fp;
    eval_flags <= read_ctx[EL_CTX_FLAGS_LSB+:8];
    eval_held0 <= read_ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4];
    eval_held1 <= read_ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];
    eval_low0  <= read_ctx[EL_CTX_LOWSEQ0_LSB+:32];
    eval_low1  <= read_ctx[EL_CTX_LOWSEQ1_LSB+:32];
    eval_seen  <= read_ctx[EL_CTX_SEEN_LSB+:32];
    eval_slot  <= read_ctx[EL_CTX_SLOT_LSB+:SLOT_W];
  end

  // The watch word and the context fields are registered once more before
  // the ages are taken, so the RAM read and its row select are not in front
  // of the 32-bit subtracts.
  reg                check_valid;
  reg                check_evict;
  reg [VICTIM_W-1:0] check_victim;
  reg [  FLOW_W-1:0] check_flow;
  reg [ FP_HI_W-1:0] check_fp;
  reg [         7:0] check_flags;
  reg [         3:0] check_held0;
  reg [         3:0] check_held1;
  reg [        31:0] check_low0;
  reg [        31:0] check_low1;
  reg [        31:0] check_seen;
  reg [  SLOT_W-1:0] check_slot;
  reg [EL_FCH_W-1:0] watch_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_evict <= 1'b0;
    end else begin
      check_valid <= eval_valid;
      check_evict <= eval_evict;
    end
  end

  always @(posedge clk) begin
    check_flow  <= eval_flow;
    check_victim <= eval_victim;
    check_fp    <= eval_fp;
    check_flags <= eval_flags;
    check_held0 <= eval_held0;
    check_held1 <= eval_held1;
    check_low0  <= eval_low0;
    check_low1  <= eval_low1;
    check_seen  <= eval_seen;
    check_slot  <= eval_slot;
    watch_word  <= watch_rdata;
  end

  // ==========================================================================
  // Timer conditions
  // ==========================================================================
  // The time and the timeouts are registered at the port, because they reach
  // the unit late in the cycle; a delay of one cycle is far below a tick.
  reg [EL_TIME_W-1:0] now_q;
  reg [EL_TIME_W-1:0] idle_timeout_q;
  reg [EL_TIME_W-1:0] hold_timeout_q;

  always @(posedge clk) begin
    now_q          <= now;
    idle_timeout_q <= cfg_idle_timeout;
    hold_timeout_q <= cfg_hold_timeout;
  end

  wire [3:0] held0 = check_held0;
  wire [3:0] held1 = check_held1;
  wire flow_live = check_flags[EL_CTXF_VALID] && !check_flags[EL_CTXF_CLOSING];
  wire holding = (held0 != 4'd0) || (held1 != 4'd0);
  wire hold_dir = (held0 == 4'd0);
  wire [31:0] hold_low = hold_dir ? check_low1 : check_low0;
  wire [3:0] hold_count = hold_dir ? held1 : held0;
  wire [31:0] idle_age = now_q - check_seen;
  wire idle_due = aging_on && flow_live && (idle_age >= idle_timeout_q);
  wire watch_same = watch_word[EL_FCH_VALID] && (watch_word[EL_FCH_DIR] == hold_dir) &&
      (watch_word[EL_FCH_LOW_LSB+:32] == hold_low);
  wire [31:0] hold_age = now_q - watch_word[EL_FCH_SINCE_LSB+:32];
  wire hold_due = flow_live && holding && watch_same && (hold_age >= hold_timeout_q);

  wire timer_in_ready;
  wire emit = check_valid && !check_evict && (idle_due || hold_due) && timer_in_ready;

  reg [FCR_W-1:0] timer_word;
  always @* begin
    timer_word = {FCR_W{1'b0}};
    timer_word[EL_FCR_FLOW_LSB+:FLOW_W] = check_flow;
    timer_word[FCR_FP_LSB+:FP_HI_W] = check_fp;
    if (idle_due) begin
      timer_word[FCR_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_IDLE_TMO;
    end else begin
      timer_word[FCR_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_HOLD_TMO;
      timer_word[FCR_DIR_LSB] = hold_dir;
      timer_word[FCR_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = hold_low;
      timer_word[FCR_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = hold_count;
    end
  end

  // Watch update: restart on a new lowest held segment, rearm after a timeout
  reg [EL_FCH_W-1:0] update_word;
  always @* begin
    update_word = {EL_FCH_W{1'b0}};
    if (flow_live && holding) begin
      update_word[EL_FCH_VALID] = 1'b1;
      update_word[EL_FCH_DIR] = hold_dir;
      update_word[EL_FCH_LOW_LSB+:32] = hold_low;
      update_word[EL_FCH_SINCE_LSB+:32] = (watch_same && !(hold_due && emit && !idle_due)) ?
          watch_word[EL_FCH_SINCE_LSB+:32] : now_q;
      update_word[EL_FCH_FIRED] = watch_same &&
          (watch_word[EL_FCH_FIRED] || (hold_due && emit && !idle_due));
    end
  end

  // Off-chip timer of an evicted way. It keeps the start of the watch word
  // when that watches the same segment. A segment whose timeout was raised
  // is due at once, because that pseudo-packet may have met the new flow.
  reg [EL_FCE_W-1:0] off_timer;
  always @* begin
    off_timer = {EL_FCE_W{1'b0}};
    off_timer[EL_FCE_DIR] = hold_dir;
    off_timer[EL_FCE_LOW_LSB+:32] = hold_low;
    off_timer[EL_FCE_COUNT_LSB+:4] = hold_count;
    off_timer[EL_FCE_SINCE_LSB+:32] = !watch_same ? now_q :
        (watch_word[EL_FCH_FIRED] ? now_q - hold_timeout_q : watch_word[EL_FCH_SINCE_LSB+:32]);
  end

  assign off_valid  = check_valid && (check_evict || !(flow_live && holding));
  assign off_evict  = check_evict;
  assign off_victim = check_victim;
  assign off_hold   = flow_live && holding;
  assign off_slot   = check_slot;
  assign off_word   = off_timer;

  // The write is registered so that the age compares do not drive the write
  // data of all the macro rows. It lands three cycles after the entry's read;
  // no read meets it, as every step reads the next entry (checker).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_we <= 1'b0;
    end else begin
      watch_we <= check_valid && !check_evict;
    end
  end

  always @(posedge clk) begin
    watch_waddr <= check_flow;
    watch_wdata <= update_word;
  end

  wire [1:0] timer_count;
  el_fifo #(
      .WIDTH(FCR_W),
      .DEPTH(2)
  ) u_timer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (timer_in_ready),
      .in_data  (timer_word),
      .out_valid(timer_valid),
      .out_ready(timer_ready),
      .out_data (timer_data),
      .count    (timer_count)
  );

  assign idle = !init_busy && !step_valid && !eval_valid && !check_valid && !watch_we &&
      (timer_count == 2'd0);

endmodule
