// ============================================================================
// el_fcache_issue.v : operation sources and issue priority
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"
`include "el_rsm_defs.vh"

module el_fcache_issue #(
    parameter integer OWNER_W = EL_FC_OWNER_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer KEY_W = EL_KEY_W,
    parameter integer BUCKET_W = EL_BUCKET_W,
    parameter integer FLOW_W = SET_W + WAY_W,
    // derived, never set by an instance
    parameter integer FCR_W = EL_FCR_W + (FLOW_W - EL_FLOW_W) + ((FP_W - SET_W) - EL_FC_FP_HI_W),
    parameter integer FCP_W = EL_FCP_W + (SET_W - EL_CACHE_SET_W) + (WAY_W - EL_FC_WAY_W) +
        (OWNER_W - EL_FC_OWNER_W) + (SLOT_W - EL_SLOT_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (FP_W - EL_FP_W) + (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W),
    parameter integer FCS_W = EL_FCS_W + (SLOT_W - EL_SLOT_W)
) (
    input wire clk,
    input wire rst_n,

    // issue permissions
    input wire enable,
    input wire ctx_room,
    input wire sweep_room,
    input wire hold_backlog,
    input wire lookup_room,
    input wire node_room,
    input wire park_room,

    // table responses
    input  wire             rsp_valid,
    output wire             rsp_ready,
    // tag bits above the owner index are used by delete acknowledges only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [FCS_W-1:0] rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [SET_W-1:0] rsp_set,

    // replay and retry candidates
    input wire               replay_valid,
    input wire [OWNER_W-1:0] replay_owner,
    input wire [  SET_W-1:0] replay_set,
    input wire               retry_valid,
    input wire [OWNER_W-1:0] retry_owner,
    input wire [  SET_W-1:0] retry_set,

    // re-injection, with the queue it lands in
    input  wire                         rsm_valid,
    output wire                         rsm_ready,
    input  wire [         EL_PKT_W-1:0] rsm_pkt,
    input  wire [           FLOW_W-1:0] rsm_flow,
    input  wire [EL_RSM_FC_QUEUE_W-1:0] rsm_queued,
    input  wire                         rsm_landed,

    // operation ports: el_tcp, el_disp, el_rsm, el_pbuf
    input  wire [            3:0] port_valid,
    output wire [            3:0] port_ready,
    input  wire [4*EL_FCOP_W-1:0] port_op,
    input  wire [   4*FLOW_W-1:0] port_flow,

    // timer pseudo-packets
    input  wire             timer_valid,
    output wire             timer_ready,
    input  wire [FCR_W-1:0] timer_data,

    // probe
    input  wire              probe_valid,
    output wire              probe_ready,
    input  wire [  FP_W-1:0] probe_fp,
    input  wire [SLOT_W-1:0] probe_slot,

    // resident sweep step
    input  wire              sweep_valid,
    output wire              sweep_ready,
    input  wire [FLOW_W-1:0] sweep_flow,

    // lookups: HOLD_TMO of off-chip timers, AGE_LOAD from the table,
    // packets from el_fkey
    input  wire                hold_valid,
    output wire                hold_ready,
    input  wire [   KEY_W-1:0] hold_key,
    input  wire [BUCKET_W-1:0] hold_bucket1,
    input  wire [BUCKET_W-1:0] hold_bucket2,
    input  wire [    FP_W-1:0] hold_fp,
    input  wire                hold_dir,
    input  wire [EL_AUX_W-1:0] hold_aux,
    input  wire                age_valid,
    output wire                age_ready,
    input  wire [   KEY_W-1:0] age_key,
    input  wire [BUCKET_W-1:0] age_bucket1,
    input  wire [BUCKET_W-1:0] age_bucket2,
    input  wire [    FP_W-1:0] age_fp,
    input  wire                fkey_valid,
    output wire                fkey_ready,
    input  wire [EL_PKT_W-1:0] fkey_pkt,
    input  wire [   KEY_W-1:0] fkey_key,
    input  wire [BUCKET_W-1:0] fkey_bucket1,
    input  wire [BUCKET_W-1:0] fkey_bucket2,
    input  wire [    FP_W-1:0] fkey_fp,

    // issued operation
    output reg             op_valid,
    output reg [FCP_W-1:0] op
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer FP_HI_W = FP_W - SET_W;

  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;
  localparam integer VICTIM_SHIFT = VICTIM_W - EL_FC_VICTIM_W;
  localparam integer KEY_SHIFT = KEY_W - EL_KEY_W;
  localparam integer BUCKET_SHIFT = BUCKET_W - EL_BUCKET_W;

  localparam integer FCR_FP_LSB = EL_FCR_FP_LSB + FLOW_SHIFT;
  localparam integer FCR_PTYPE_LSB = EL_FCR_PTYPE_LSB + FLOW_SHIFT + FP_HI_SHIFT;
  localparam integer FCR_DIR_LSB = EL_FCR_DIR_LSB + FLOW_SHIFT + FP_HI_SHIFT;
  localparam integer FCR_AUX_LSB = EL_FCR_AUX_LSB + FLOW_SHIFT + FP_HI_SHIFT;
  localparam integer FCP_WAY_LSB = EL_FCP_WAY_LSB + SET_SHIFT;
  localparam integer FCP_OWNER_LSB = EL_FCP_OWNER_LSB + SET_SHIFT + WAY_SHIFT;
  localparam integer FCP_PORTOP_LSB = EL_FCP_PORTOP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;
  localparam integer FCP_STATUS_LSB = EL_FCP_STATUS_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;
  localparam integer FCP_SLOT_LSB = EL_FCP_SLOT_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT;
  localparam integer FCP_VICTIM_LSB = EL_FCP_VICTIM_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT;
  localparam integer FCP_CREATE = EL_FCP_CREATE + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT;
  localparam integer FCP_PKT_LSB = EL_FCP_PKT_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_KEY_LSB = EL_FCP_KEY_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_B1_LSB = EL_FCP_B1_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT;
  localparam integer FCP_B2_LSB = EL_FCP_B2_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT + BUCKET_SHIFT;
  localparam integer FCP_FP_LSB = EL_FCP_FP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;

  // ==========================================================================
  // Held lookup
  // ==========================================================================
  // fkey_ready comes from a flop, so the output waits for no credit or issue
  // pick. A lookup accepted but not issued in its cycle is held here, and the
  // port stays closed until it issues. Each reason to hold it keeps an
  // operation, a command or a miss entry busy, so idle stays low meanwhile.
  reg                 held_valid;
  reg  [EL_PKT_W-1:0] held_pkt;
  reg  [   KEY_W-1:0] held_key;
  reg  [BUCKET_W-1:0] held_bucket1;
  reg  [BUCKET_W-1:0] held_bucket2;
  reg  [    FP_W-1:0] held_fp;

  wire                fkey_accept = fkey_valid && fkey_ready;
  wire                lookup_valid = held_valid || fkey_accept;
  wire [EL_PKT_W-1:0] lookup_pkt = held_valid ? held_pkt : fkey_pkt;
  wire [   KEY_W-1:0] lookup_key = held_valid ? held_key : fkey_key;
  wire [BUCKET_W-1:0] lookup_bucket1 = held_valid ? held_bucket1 : fkey_bucket1;
  wire [BUCKET_W-1:0] lookup_bucket2 = held_valid ? held_bucket2 : fkey_bucket2;
  wire [    FP_W-1:0] lookup_fp = held_valid ? held_fp : fkey_fp;

  assign fkey_ready = enable && !held_valid;

  // ==========================================================================
  // Source requests
  // ==========================================================================
  wire [EL_FTQ_KIND_W-1:0] rsp_kind = rsp_data[EL_FCS_KIND_LSB+:EL_FTQ_KIND_W];
  wire                     rsp_needs_ctx = (rsp_kind == EL_FTQ_LOOKUP);
  wire [              3:0] port_is_park;
  genvar port_index;
  generate
    for (port_index = 0; port_index < 4; port_index = port_index + 1) begin : g_port
      assign port_is_park[port_index] = (port_op[port_index*EL_FCOP_W+:EL_FCOP_W] == EL_FCOP_PARK);
    end
  endgenerate

  // el_rsm records wait for room in their own queue only, never for the
  // command queue, whose drain depends on el_tcp taking packet records
  reg [EL_RSM_FC_QUEUE_W-1:0] rsm_flight;
  wire rsm_room = ({1'b0, rsm_queued} + {1'b0, rsm_flight}) < EL_RSM_FC_QUEUE[EL_RSM_FC_QUEUE_W:0];

  wire want_rsp = rsp_valid && (!rsp_needs_ctx || ctx_room);
  wire want_replay = replay_valid && ctx_room;
  wire want_retry = retry_valid && ctx_room;
  wire want_rsm = rsm_valid && rsm_room;
  wire [3:0] port_eligible = port_valid & ~(port_is_park &{4{!park_room}});
  wire want_port = |port_eligible;
  wire want_timer = timer_valid && ctx_room && node_room;
  wire want_probe = probe_valid;
  wire want_sweep = sweep_valid && sweep_room;
  wire lookup_ok = ctx_room && lookup_room && node_room;
  wire want_hold = hold_valid && lookup_ok;
  wire want_age = age_valid && lookup_ok;
  wire want_fkey = lookup_valid && lookup_ok && !hold_backlog;

  // ==========================================================================
  // Priority: responses, replays, retries, re-injection, ports, timers,
  // probes, sweep, then lookups
  // ==========================================================================
  wire pick_rsp = enable && want_rsp;
  wire pick_replay = enable && !want_rsp && want_replay;
  wire pick_retry = enable && !want_rsp && !want_replay && want_retry;
  wire above_rsm = want_rsp || want_replay || want_retry;
  wire pick_rsm = enable && !above_rsm && want_rsm;
  wire above_port = above_rsm || want_rsm;
  wire pick_port = enable && !above_port && want_port;
  wire above_timer = above_port || want_port;
  wire pick_timer = enable && !above_timer && want_timer;
  wire above_probe = above_timer || want_timer;
  wire pick_probe = enable && !above_probe && want_probe;
  wire above_sweep = above_probe || want_probe;
  wire pick_sweep = enable && !above_sweep && want_sweep;
  wire above_hold = above_sweep || want_sweep;
  wire pick_hold = enable && !above_hold && want_hold;
  wire above_age = above_hold || want_hold;
  wire pick_age = enable && !above_age && want_age;
  wire pick_fkey = enable && !above_age && !want_age && want_fkey;

  wire [3:0] port_grant;
  el_rr_arb #(
      .N(4)
  ) u_port_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (port_eligible),
      .grant (port_grant),
      .accept(pick_port)
  );

  // records between the pick and their queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsm_flight <= {EL_RSM_FC_QUEUE_W{1'b0}};
    end else begin
      rsm_flight <= rsm_flight + {{(EL_RSM_FC_QUEUE_W - 1) {1'b0}}, pick_rsm} -
          {{(EL_RSM_FC_QUEUE_W - 1) {1'b0}}, rsm_landed};
    end
  end

  assign rsp_ready   = pick_rsp;
  assign rsm_ready   = pick_rsm;
  assign port_ready  = pick_port ? port_grant : 4'd0;
  assign timer_ready = pick_timer;
  assign probe_ready = pick_probe;
  assign sweep_ready = pick_sweep;
  assign hold_ready  = pick_hold;
  assign age_ready   = pick_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= lookup_valid && !pick_fkey;
    end
  end

  always @(posedge clk) begin
    if (fkey_accept) begin
      held_pkt     <= fkey_pkt;
      held_key     <= fkey_key;
      held_bucket1 <= fkey_bucket1;
      held_bucket2 <= fkey_bucket2;
      held_fp      <= fkey_fp;
    end
  end

  // ==========================================================================
  // Operation record
  // ==========================================================================
  reg [EL_FCOP_W-1:0] port_op_pick;
  reg [FLOW_W-1:0] port_flow_pick;
  integer grant_index;
  always @* begin
    port_op_pick   = {EL_FCOP_W{1'b0}};
    port_flow_pick = {FLOW_W{1'b0}};
    for (grant_index = 0; grant_index < 4; grant_index = grant_index + 1) begin
      if (port_grant[grant_index]) begin
        port_op_pick   = port_op[grant_index*EL_FCOP_W+:EL_FCOP_W];
        port_flow_pick = port_flow[grant_index*FLOW_W+:FLOW_W];
      end
    end
  end

  wire [OWNER_W-1:0] rsp_tag = rsp_data[EL_FCS_TAG_LSB+:OWNER_W];
  wire [EL_LKS_W-1:0] rsp_status = rsp_data[EL_FCS_STATUS_LSB+:EL_LKS_W];
  wire rsp_refused = (rsp_status == EL_LKS_FULL) || (rsp_status == EL_LKS_ABSENT);
  wire [FLOW_W-1:0] timer_flow = timer_data[EL_FCR_FLOW_LSB+:FLOW_W];

  // pseudo-packet records
  reg [EL_PKT_W-1:0] timer_pkt;
  reg [EL_PKT_W-1:0] age_pkt;
  reg [EL_PKT_W-1:0] hold_pkt;
  always @* begin
    timer_pkt = {EL_PKT_W{1'b0}};
    timer_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = timer_data[FCR_PTYPE_LSB+:EL_PTYPE_W];
    timer_pkt[EL_PKT_DIR_LSB] = timer_data[FCR_DIR_LSB];
    timer_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = timer_data[FCR_AUX_LSB+:EL_AUX_W];
    age_pkt = {EL_PKT_W{1'b0}};
    age_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_AGE_LOAD;
    hold_pkt = {EL_PKT_W{1'b0}};
    hold_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_HOLD_TMO;
    hold_pkt[EL_PKT_DIR_LSB] = hold_dir;
    hold_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = hold_aux;
  end

  wire fkey_create = lookup_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_SYN] || lookup_pkt[EL_PKT_UDP_LSB];

  reg [FCP_W-1:0] op_next;
  always @* begin
    op_next = {FCP_W{1'b0}};
    if (pick_rsp) begin
      op_next[EL_FCP_SET_LSB+:SET_W] = rsp_set;
      op_next[FCP_STATUS_LSB+:EL_LKS_W] = rsp_status;
      op_next[FCP_SLOT_LSB+:SLOT_W] = rsp_data[EL_FCS_SLOT_LSB+:SLOT_W];
      op_next[FCP_OWNER_LSB+:OWNER_W] = rsp_tag[OWNER_W-1:0];
      op_next[FCP_VICTIM_LSB+:VICTIM_W] = rsp_tag[VICTIM_W-1:0];
      op_next[FCP_WAY_LSB+:WAY_W] = rsp_tag[WAY_W-1:0];
      if (rsp_kind == EL_FTQ_LOOKUP) begin
        op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = rsp_refused ? EL_FCO_REFUSE : EL_FCO_FILL;
      end else if (rsp_kind == EL_FTQ_WRITE) begin
        op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_WRITE_ACK;
      end else begin
        op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_DELETE_ACK;
      end
    end else if (pick_replay) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_REPLAY;
      op_next[EL_FCP_SET_LSB+:SET_W] = replay_set;
      op_next[FCP_OWNER_LSB+:OWNER_W] = replay_owner;
    end else if (pick_retry) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_RETRY;
      op_next[EL_FCP_SET_LSB+:SET_W] = retry_set;
      op_next[FCP_OWNER_LSB+:OWNER_W] = retry_owner;
    end else if (pick_rsm) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_REINJECT;
      op_next[EL_FCP_SET_LSB+:SET_W] = rsm_flow[FLOW_W-1:WAY_W];
      op_next[FCP_WAY_LSB+:WAY_W] = rsm_flow[WAY_W-1:0];
      op_next[FCP_PKT_LSB+:EL_PKT_W] = rsm_pkt;
    end else if (pick_port) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_PORT;
      op_next[EL_FCP_SET_LSB+:SET_W] = port_flow_pick[FLOW_W-1:WAY_W];
      op_next[FCP_WAY_LSB+:WAY_W] = port_flow_pick[WAY_W-1:0];
      op_next[FCP_PORTOP_LSB+:EL_FCOP_W] = port_op_pick;
    end else if (pick_timer) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_TIMER;
      op_next[EL_FCP_SET_LSB+:SET_W] = timer_flow[FLOW_W-1:WAY_W];
      op_next[FCP_WAY_LSB+:WAY_W] = timer_flow[WAY_W-1:0];
      op_next[FCP_PKT_LSB+:EL_PKT_W] = timer_pkt;
      op_next[FCP_FP_LSB+SET_W+:FP_HI_W] = timer_data[FCR_FP_LSB+:FP_HI_W];
    end else if (pick_probe) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_PROBE;
      op_next[EL_FCP_SET_LSB+:SET_W] = probe_fp[SET_W-1:0];
      op_next[FCP_FP_LSB+:FP_W] = probe_fp;
      op_next[FCP_SLOT_LSB+:SLOT_W] = probe_slot;
    end else if (pick_sweep) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_SWEEP;
      op_next[EL_FCP_SET_LSB+:SET_W] = sweep_flow[FLOW_W-1:WAY_W];
      op_next[FCP_WAY_LSB+:WAY_W] = sweep_flow[WAY_W-1:0];
    end else if (pick_hold) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_LOOKUP;
      op_next[EL_FCP_SET_LSB+:SET_W] = hold_fp[SET_W-1:0];
      op_next[FCP_PKT_LSB+:EL_PKT_W] = hold_pkt;
      op_next[FCP_KEY_LSB+:KEY_W] = hold_key;
      op_next[FCP_B1_LSB+:BUCKET_W] = hold_bucket1;
      op_next[FCP_B2_LSB+:BUCKET_W] = hold_bucket2;
      op_next[FCP_FP_LSB+:FP_W] = hold_fp;
    end else if (pick_age) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_LOOKUP;
      op_next[EL_FCP_SET_LSB+:SET_W] = age_fp[SET_W-1:0];
      op_next[FCP_PKT_LSB+:EL_PKT_W] = age_pkt;
      op_next[FCP_KEY_LSB+:KEY_W] = age_key;
      op_next[FCP_B1_LSB+:BUCKET_W] = age_bucket1;
      op_next[FCP_B2_LSB+:BUCKET_W] = age_bucket2;
      op_next[FCP_FP_LSB+:FP_W] = age_fp;
    end else if (pick_fkey) begin
      op_next[EL_FCP_KIND_LSB+:EL_FCO_W] = EL_FCO_LOOKUP;
      op_next[EL_FCP_SET_LSB+:SET_W] = lookup_fp[SET_W-1:0];
      op_next[FCP_PKT_LSB+:EL_PKT_W] = lookup_pkt;
      op_next[FCP_KEY_LSB+:KEY_W] = lookup_key;
      op_next[FCP_B1_LSB+:BUCKET_W] = lookup_bucket1;
      op_next[FCP_B2_LSB+:BUCKET_W] = lookup_bucket2;
      op_next[FCP_FP_LSB+:FP_W] = lookup_fp;
      op_next[FCP_CREATE] = fkey_create;
    end
  end

  wire picked = pick_rsp || pick_replay || pick_retry || pick_rsm || pick_port || pick_timer ||
      pick_probe || pick_sweep || pick_hold || pick_age || pick_fkey;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= picked;
    end
  end

  always @(posedge clk) begin
    op <= op_next;
  end

endmodule
