// ============================================================================
// el_fcache_ctx.v : banked context store and delivery
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"
`include "el_rsm_defs.vh"

module el_fcache_ctx #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer VICTIMS = EL_FC_VICTIMS,
    parameter integer MISS_W = EL_FC_MISS_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer FLOW_W = SET_W + WAY_W,
    parameter integer HOLD_W = EL_FC_HOLD_W,
    // derived, never set by an instance
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer FCQ_W = EL_FCQ_W + (FLOW_W - EL_FLOW_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (MISS_W - EL_FC_MISS_W) + (SLOT_W - EL_SLOT_W) + (FP_HI_W - EL_FC_FP_HI_W)
) (
    input wire clk,
    input wire rst_n,

    // client ports open once the tags are invalid
    input wire enable,

    // commands from the pipeline, records from el_rsm apart
    input  wire                         cmd_valid,
    input  wire                         rsm_cmd_valid,
    input  wire [            FCQ_W-1:0] cmd_data,
    output wire [                  3:0] cmd_count,
    output wire [EL_RSM_FC_QUEUE_W-1:0] rsm_count,
    output wire [   EL_FC_SWEEPQ_W-1:0] sweep_count,

    // client ports
    input  wire                     tcp_ctx_valid,
    output wire                     tcp_ctx_ready,
    input  wire [       FLOW_W-1:0] tcp_ctx_flow,
    input  wire [EL_CTX_MASK_W-1:0] tcp_ctx_mask,
    input  wire [     EL_CTX_W-1:0] tcp_ctx_data,
    input  wire                     disp_ctx_valid,
    output wire                     disp_ctx_ready,
    input  wire                     disp_ctx_write,
    input  wire [       FLOW_W-1:0] disp_ctx_flow,
    input  wire [EL_CTX_MASK_W-1:0] disp_ctx_mask,
    input  wire [     EL_CTX_W-1:0] disp_ctx_data,
    output reg                      disp_ctx_rvalid,
    output wire [     EL_CTX_W-1:0] disp_ctx_rdata,
    input  wire                     act_ctx_valid,
    output wire                     act_ctx_ready,
    input  wire                     act_ctx_record,
    input  wire [       FLOW_W-1:0] act_ctx_flow,
    input  wire [   EL_EPOCH_W-1:0] act_ctx_epoch,
    input  wire [EL_CTX_MASK_W-1:0] act_ctx_mask,
    input  wire [     EL_CTX_W-1:0] act_ctx_data,

    // delivery to el_tcp
    output wire                tcp_valid,
    input  wire                tcp_ready,
    output wire [EL_PKT_W-1:0] tcp_pkt,
    output wire [  FLOW_W-1:0] tcp_flow,
    output wire [EL_CTX_W-1:0] tcp_ctx,
    output wire [EL_LKS_W-1:0] tcp_status,

    // delivery of el_rsm records to el_tcp
    output wire                tcp_rsm_valid,
    input  wire                tcp_rsm_ready,
    output wire [EL_PKT_W-1:0] tcp_rsm_pkt,
    output wire [  FLOW_W-1:0] tcp_rsm_flow,
    output wire [EL_CTX_W-1:0] tcp_rsm_ctx,

    // fill data from the table
    input  wire                fill_we,
    input  wire [  MISS_W-1:0] fill_miss,
    input  wire [EL_CTX_W-1:0] fill_ctx,
    output reg                 fill_read,
    output reg  [  MISS_W-1:0] fill_read_index,

    // victim data for write-backs
    input  wire                wb_read,
    input  wire [VICTIM_W-1:0] wb_victim,
    output wire                wb_grant,
    output wire [EL_CTX_W-1:0] wb_ctx,
    output reg                 victim_ready_valid,
    output reg  [VICTIM_W-1:0] victim_ready_index,
    output reg                 victim_ready_dirty,
    output reg                 victim_lent_clear,
    output reg  [VICTIM_W-1:0] victim_lent_index,

    // resident sweep reads
    output reg                 sweep_valid,
    output reg  [  FLOW_W-1:0] sweep_flow,
    output reg  [ FP_HI_W-1:0] sweep_fp,
    output wire [EL_CTX_W-1:0] sweep_ctx,
    output reg                 evict_valid,
    output reg  [VICTIM_W-1:0] evict_victim,
    output wire                index_read_valid,
    output wire [  FLOW_W-1:0] index_read_flow,

    // off-chip timer entry of each victim
    input wire                stamp_valid,
    input wire [VICTIM_W-1:0] stamp_victim,
    input wire [  HOLD_W-1:0] stamp_index,
    input wire                stamp_dirty,

    // handle filled with a flow, and the timer entry its context named
    output reg               install_valid,
    output reg  [FLOW_W-1:0] install_flow,
    output wire [HOLD_W-1:0] install_stamp,

    output wire copy_busy,
    output wire idle
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer BANK_ADDR_W = FLOW_W - EL_FC_BANK_W;
  localparam integer BANK_WORDS = 1 << BANK_ADDR_W;

  // ==========================================================================
  // Timer entry stamp of a context
  // ==========================================================================
  // The stamp holds up to 15 index bits; a narrower index fills its low bits.
  localparam integer STAMP_W = 15;

  function automatic [HOLD_W-1:0] stamp_of(input [EL_CTX_W-1:0] ctx);
    reg [STAMP_W-1:0] wide;
    begin
      wide = {ctx[EL_FC_STAMP_TOP], ctx[EL_FC_STAMP_ACT_LSB+:2], ctx[EL_FC_STAMP_MID_LSB+:5],
              ctx[EL_FC_STAMP_LOW_LSB+:7]};
      stamp_of = wide[HOLD_W-1:0];
    end
  endfunction

  function automatic [EL_CTX_W-1:0] stamped(input [EL_CTX_W-1:0] ctx, input [HOLD_W-1:0] index);
    reg [STAMP_W-1:0] wide;
    begin
      wide = {STAMP_W{1'b0}};
      wide[HOLD_W-1:0] = index;
      stamped = ctx;
      stamped[EL_FC_STAMP_LOW_LSB+:7] = wide[6:0];
      stamped[EL_FC_STAMP_MID_LSB+:5] = wide[11:7];
      stamped[EL_FC_STAMP_ACT_LSB+:2] = wide[13:12];
      stamped[EL_FC_STAMP_TOP] = wide[14];
    end
  endfunction

  // Fields move by the width difference from the include file
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer VICTIM_SHIFT = VICTIM_W - EL_FC_VICTIM_W;
  localparam integer MISS_SHIFT = MISS_W - EL_FC_MISS_W;

  localparam integer FCQ_STATUS_LSB = EL_FCQ_STATUS_LSB + FLOW_SHIFT;
  localparam integer FCQ_PKT_LSB = EL_FCQ_PKT_LSB + FLOW_SHIFT;
  localparam integer FCQ_EVICT = EL_FCQ_EVICT + FLOW_SHIFT;
  localparam integer FCQ_VICTIM_LSB = EL_FCQ_VICTIM_LSB + FLOW_SHIFT;
  localparam integer FCQ_FROM_VICT = EL_FCQ_FROM_VICT + FLOW_SHIFT + VICTIM_SHIFT;
  localparam integer FCQ_SRC_LSB = EL_FCQ_SRC_LSB + FLOW_SHIFT + VICTIM_SHIFT;
  localparam integer FCQ_SLOT_LSB = EL_FCQ_SLOT_LSB + FLOW_SHIFT + VICTIM_SHIFT + MISS_SHIFT;
  localparam integer FCQ_FP_LSB = EL_FCQ_FP_LSB + FLOW_SHIFT + VICTIM_SHIFT + MISS_SHIFT +
      SLOT_SHIFT;

  // ==========================================================================
  // Bank and bank word of a flow handle
  // ==========================================================================
  // The bank is the low set bits, the word the other set bits and the way.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [EL_FC_BANK_W-1:0] bank_of(input [FLOW_W-1:0] flow);
    bank_of = flow[WAY_W+:EL_FC_BANK_W];
  endfunction

  function automatic [BANK_ADDR_W-1:0] bank_addr_of(input [FLOW_W-1:0] flow);
    reg [FLOW_W-1:0] joined;
    begin
      joined = ((flow >> (WAY_W + EL_FC_BANK_W)) << WAY_W) |
          {{(FLOW_W - WAY_W) {1'b0}}, flow[WAY_W-1:0]};
      bank_addr_of = joined[BANK_ADDR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Command queue
  // ==========================================================================
  localparam integer OUT_W = EL_PKT_W + FLOW_W + EL_CTX_W + EL_LKS_W;

  wire             cmdq_valid;
  wire             cmdq_pop;
  wire [FCQ_W-1:0] cmdq_head;
  wire cmd_sweep = cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] == EL_FCC_SWEEP;
  // the pipeline issues only with room for three commands ahead of its own
  /* verilator lint_off UNUSEDSIGNAL */
  wire             cmdq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo #(
      .WIDTH(FCQ_W),
      .DEPTH(EL_FC_CMDQ)
  ) u_cmdq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid && !cmd_sweep),
      .in_ready (cmdq_in_ready),
      .in_data  (cmd_data),
      .out_valid(cmdq_valid),
      .out_ready(cmdq_pop),
      .out_data (cmdq_head),
      .count    (cmd_count)
  );

  wire [EL_FCC_W-1:0] head_kind = cmdq_head[EL_FCQ_KIND_LSB+:EL_FCC_W];
  wire [  FLOW_W-1:0] head_flow = cmdq_head[EL_FCQ_FLOW_LSB+:FLOW_W];
  wire [EL_LKS_W-1:0] head_status = cmdq_head[FCQ_STATUS_LSB+:EL_LKS_W];
  wire [EL_PKT_W-1:0] head_pkt = cmdq_head[FCQ_PKT_LSB+:EL_PKT_W];
  wire                head_evict = cmdq_head[FCQ_EVICT];
  wire [VICTIM_W-1:0] head_victim = cmdq_head[FCQ_VICTIM_LSB+:VICTIM_W];
  wire                head_from_victim = cmdq_head[FCQ_FROM_VICT];
  wire [  MISS_W-1:0] head_src = cmdq_head[FCQ_SRC_LSB+:MISS_W];
  wire [  SLOT_W-1:0] head_slot = cmdq_head[FCQ_SLOT_LSB+:SLOT_W];
  wire [ FP_HI_W-1:0] head_fp = cmdq_head[FCQ_FP_LSB+:FP_HI_W];

  // ==========================================================================
  // Queue of el_rsm records
  // ==========================================================================
  // Records from el_rsm pass the packet records on a queue and delivery port
  // of their own, so el_tcp can take them while it holds packet records back.
  localparam integer RSM_W = FLOW_W + EL_PKT_W;

  wire             rsmq_valid;
  wire             rsmq_pop;
  wire [RSM_W-1:0] rsmq_head;
  // el_fcache_issue issues a record only with room for it here
  /* verilator lint_off UNUSEDSIGNAL */
  wire             rsmq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo #(
      .WIDTH(RSM_W),
      .DEPTH(EL_RSM_FC_QUEUE)
  ) u_rsmq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsm_cmd_valid),
      .in_ready (rsmq_in_ready),
      .in_data  ({cmd_data[EL_FCQ_FLOW_LSB+:FLOW_W], cmd_data[FCQ_PKT_LSB+:EL_PKT_W]}),
      .out_valid(rsmq_valid),
      .out_ready(rsmq_pop),
      .out_data (rsmq_head),
      .count    (rsm_count)
  );

  wire [  FLOW_W-1:0] rsmq_flow = rsmq_head[EL_PKT_W+:FLOW_W];
  wire [EL_PKT_W-1:0] rsmq_pkt = rsmq_head[0+:EL_PKT_W];

  // ==========================================================================
  // Queue of sweep reads
  // ==========================================================================
  // A sweep read only reads, so it passes the deliveries queued ahead of it,
  // which wait while el_tcp holds packet records back, and the hold timers
  // keep their pace whatever el_tcp takes. It never passes an install or a
  // take-back copy queued ahead of it, since those change the context and
  // the timer index of a way: each entry counts the ones still ahead of it
  // and is read when none is.
  localparam integer SWEEPS = EL_FC_SWEEPQ;
  localparam integer SWEEP_W = EL_FC_SWEEPQ_W;
  localparam integer AHEAD_W = 4;

  reg  [SWEEPS-1:0] sweepq_valid;
  reg  [SWEEP_W-1:0] sweepq_count;
  reg  [ FLOW_W-1:0] sweepq_flow [0:SWEEPS-1];
  reg  [FP_HI_W-1:0] sweepq_fp   [0:SWEEPS-1];
  reg  [AHEAD_W-1:0] sweepq_ahead[0:SWEEPS-1];
  reg  [AHEAD_W-1:0] cmdq_changes;
  wire               sweepq_pop;

  wire cmd_change = (cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] == EL_FCC_INSTALL) ||
      (cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] == EL_FCC_COPY);
  wire change_pop = cmdq_pop && ((head_kind == EL_FCC_INSTALL) || (head_kind == EL_FCC_COPY));
  wire sweep_push = cmd_valid && cmd_sweep;
  wire [SWEEP_W-1:0] sweep_join = sweepq_count - {{(SWEEP_W - 1) {1'b0}}, sweepq_pop};
  wire [AHEAD_W-1:0] changes_left = cmdq_changes - {{(AHEAD_W - 1) {1'b0}}, change_pop};
  wire sweepq_go = sweepq_valid[0] && (sweepq_ahead[0] == {AHEAD_W{1'b0}});
  integer sweep_move;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmdq_changes <= {AHEAD_W{1'b0}};
      sweepq_valid <= {SWEEPS{1'b0}};
      sweepq_count <= {SWEEP_W{1'b0}};
    end else begin
      cmdq_changes <= changes_left + {{(AHEAD_W - 1) {1'b0}}, cmd_valid && cmd_change};
      for (sweep_move = 0; sweep_move < SWEEPS; sweep_move = sweep_move + 1) begin
        if (sweepq_pop) begin
          sweepq_valid[sweep_move] <= (sweep_move + 1 < SWEEPS) ?
              sweepq_valid[(sweep_move+1)%SWEEPS] : 1'b0;
        end
      end
      if (sweep_push) sweepq_valid[sweep_join] <= 1'b1;
      sweepq_count <= sweep_join + {{(SWEEP_W - 1) {1'b0}}, sweep_push};
    end
  end

  always @(posedge clk) begin
    for (sweep_move = 0; sweep_move < SWEEPS; sweep_move = sweep_move + 1) begin
      if (sweepq_pop && (sweep_move + 1 < SWEEPS)) begin
        sweepq_flow[sweep_move]  <= sweepq_flow[(sweep_move+1)%SWEEPS];
        sweepq_fp[sweep_move]    <= sweepq_fp[(sweep_move+1)%SWEEPS];
        sweepq_ahead[sweep_move] <= sweepq_ahead[(sweep_move+1)%SWEEPS] -
            {{(AHEAD_W - 1) {1'b0}}, change_pop && (sweepq_ahead[(sweep_move+1)%SWEEPS] != 0)};
      end else if (!sweepq_pop) begin
        sweepq_ahead[sweep_move] <= sweepq_ahead[sweep_move] -
            {{(AHEAD_W - 1) {1'b0}}, change_pop && (sweepq_ahead[sweep_move] != 0)};
      end
    end
    if (sweep_push) begin
      sweepq_flow[sweep_join]  <= cmd_data[EL_FCQ_FLOW_LSB+:FLOW_W];
      sweepq_fp[sweep_join]    <= cmd_data[FCQ_FP_LSB+:FP_HI_W];
      sweepq_ahead[sweep_join] <= changes_left;
    end
  end

  assign sweep_count = sweepq_count;

  // ==========================================================================
  // Delivery queues toward el_tcp (section below the banks)
  // ==========================================================================
  reg                 out_push;
  reg  [   OUT_W-1:0] out_word;
  // deliveries start only with room in this queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire                out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                out_valid;
  wire [   OUT_W-1:0] out_head;
  wire [         1:0] out_count;

  assign tcp_valid  = out_valid;
  assign tcp_pkt    = out_head[0+:EL_PKT_W];
  assign tcp_flow   = out_head[EL_PKT_W+:FLOW_W];
  assign tcp_ctx    = out_head[EL_PKT_W+FLOW_W+:EL_CTX_W];
  assign tcp_status = out_head[EL_PKT_W+FLOW_W+EL_CTX_W+:EL_LKS_W];

  reg              rsm_out_push;
  reg  [OUT_W-1:0] rsm_out_word;
  // el_rsm records are read only with room in their queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire             rsm_out_in_ready;
  wire [OUT_W-1:0] rsm_out_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             rsm_out_valid;
  wire [      1:0] rsm_out_count;

  assign tcp_rsm_valid = rsm_out_valid;
  assign tcp_rsm_pkt   = rsm_out_head[0+:EL_PKT_W];
  assign tcp_rsm_flow  = rsm_out_head[EL_PKT_W+:FLOW_W];
  assign tcp_rsm_ctx   = rsm_out_head[EL_PKT_W+FLOW_W+:EL_CTX_W];

  // ==========================================================================
  // Internal requester
  // ==========================================================================
  reg ib_valid;
  reg [EL_FCC_W-1:0] ib_kind;
  reg [EL_FC_BANK_W-1:0] ib_bank;
  reg [FLOW_W-1:0] ib_flow;
  reg [EL_LKS_W-1:0] ib_status;
  reg [EL_PKT_W-1:0] ib_pkt;
  reg [VICTIM_W-1:0] ib_victim;
  reg [SLOT_W-1:0] ib_slot;
  reg [FP_HI_W-1:0] ib_fp;
  reg ib_rsm;

  // evict half of an install done, install half next
  reg head_evicted;

  wire head_tracked = (head_status == EL_LKS_HIT) || (head_status == EL_LKS_NEW);
  wire ib_deliver = ib_valid && (ib_kind == EL_FCC_DELIVER) && !ib_rsm;
  wire out_room = ({1'b0, out_count} + {1'b0, out_push} + {1'b0, ib_deliver}) < 3'd2;
  wire rsm_out_room = ({1'b0, rsm_out_count} + {1'b0, rsm_out_push} +
                       {1'b0, ib_valid && ib_rsm}) < 3'd2;
  reg copy_pending;
  // A victim's context is read for a take-back only once its timer entry is
  // decided, a fixed few cycles after its eviction.
  reg [VICTIMS-1:0] victim_undecided;
  wire head_copy = cmdq_valid && (head_kind == EL_FCC_COPY) && !copy_pending &&
      !victim_undecided[head_victim];
  wire head_direct = cmdq_valid && (head_kind == EL_FCC_DELIVER) && !head_tracked;
  wire head_evict_now = (head_kind == EL_FCC_INSTALL) && head_evict && !head_evicted;
  wire source_wait = (head_kind == EL_FCC_INSTALL) && !head_evict_now && head_from_victim &&
      victim_undecided[head_src[VICTIM_W-1:0]];

  // internal requester: el_rsm records first, then sweep reads, then the
  // command queue head
  wire int_rsm = rsmq_valid && rsm_out_room;
  wire int_sweep = !int_rsm && sweepq_go;
  wire int_main = cmdq_valid && !head_direct && (head_kind != EL_FCC_COPY) && !copy_pending &&
      !source_wait && ((head_kind != EL_FCC_DELIVER) || out_room);
  wire int_bank_req = int_rsm || int_sweep || int_main;
  wire [FLOW_W-1:0] int_flow = int_rsm ? rsmq_flow : int_sweep ? sweepq_flow[0] : head_flow;
  wire [EL_FC_BANK_W-1:0] int_bank = bank_of(int_flow);
  wire int_source_read = !int_rsm && !int_sweep && (head_kind == EL_FCC_INSTALL) && !head_evict_now;

  wire [EL_FC_BANKS-1:0] bank_int_grant;
  wire int_granted = |bank_int_grant;
  wire main_granted = int_granted && !int_rsm && !int_sweep;
  wire direct_go = head_direct && out_room && !ib_deliver;

  // a take-back copies its victim entry into the fill RAM of its miss entry
  assign cmdq_pop = direct_go || head_copy || (main_granted && !head_evict_now);
  assign rsmq_pop = int_granted && int_rsm;
  assign sweepq_pop = int_granted && int_sweep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_evicted <= 1'b0;
    end else if (main_granted && head_evict_now) begin
      head_evicted <= 1'b1;
    end else if (cmdq_pop) begin
      head_evicted <= 1'b0;
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [EL_FC_BANK_W-1:0] tcp_bank = bank_of(tcp_ctx_flow);
  wire [EL_FC_BANK_W-1:0] disp_bank = bank_of(disp_ctx_flow);
  wire [EL_FC_BANK_W-1:0] act_bank = bank_of(act_ctx_flow);

  wire [EL_FC_BANKS-1:0] bank_tcp_grant;
  wire [EL_FC_BANKS-1:0] bank_disp_grant;
  wire [EL_FC_BANKS-1:0] bank_act_grant;
  wire [EL_FC_BANKS*EL_CTX_W-1:0] bank_rdata;

  // write half of a read-modify-write, per bank, and the compare cycle
  // that a write of a drop mark spends between its read and its write
  reg [EL_FC_BANKS-1:0] wb_pending;
  reg [EL_FC_BANKS-1:0] wb_hold;
  reg [EL_FC_BANKS-1:0] wb_install;
  reg [EL_FC_BANKS-1:0] wb_tcp;
  reg [EL_FC_BANKS-1:0] wb_record;
  reg [EL_CTX_MASK_W-1:0] wb_mask[0:EL_FC_BANKS-1];
  reg [EL_CTX_W-1:0] wb_data[0:EL_FC_BANKS-1];
  reg [EL_EPOCH_W-1:0] wb_epoch[0:EL_FC_BANKS-1];
  reg [BANK_ADDR_W-1:0] wb_addr[0:EL_FC_BANKS-1];

  // bytes each write half applies, after the drop-record rules
  wire [EL_FC_BANKS*EL_CTX_MASK_W-1:0] bank_apply_mask;
  wire [EL_FC_BANKS*EL_CTX_W-1:0] bank_apply_data;

  // ==========================================================================
  // Drop-record fields
  // ==========================================================================

  wire [EL_CTX_W-1:0] source_rdata;

  // dirty flag of every way, read by the evict half of an install
  wire install_dirty = head_from_victim || (head_status == EL_LKS_NEW);
  wire [EL_FC_BANKS-1:0] bank_dirty;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < EL_FC_BANKS; bank_index = bank_index + 1) begin : g_bank
      wire [3:0] bank_req;
      wire [3:0] bank_grant;
      assign bank_req[EL_FC_REQ_TCP]  = enable && tcp_ctx_valid && (tcp_bank == bank_index);
      assign bank_req[EL_FC_REQ_DISP] = enable && disp_ctx_valid && (disp_bank == bank_index);
      assign bank_req[EL_FC_REQ_ACT]  = enable && act_ctx_valid && (act_bank == bank_index);
      assign bank_req[EL_FC_REQ_INT]  = int_bank_req && (int_bank == bank_index);

      wire bank_free = !wb_pending[bank_index] && !wb_hold[bank_index];
      wire [3:0] bank_arb_grant;

      el_rr_arb #(
          .N(4)
      ) u_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (bank_req),
          .grant (bank_arb_grant),
          .accept(bank_free)
      );

      assign bank_grant = bank_free ? bank_arb_grant : 4'd0;
      assign bank_tcp_grant[bank_index] = bank_grant[EL_FC_REQ_TCP];
      assign bank_disp_grant[bank_index] = bank_grant[EL_FC_REQ_DISP];
      assign bank_act_grant[bank_index] = bank_grant[EL_FC_REQ_ACT];
      assign bank_int_grant[bank_index] = bank_grant[EL_FC_REQ_INT];

      // Granted request; its bank bits are this bank
      /* verilator lint_off UNUSEDSIGNAL */
      reg [FLOW_W-1:0] grant_flow;
      /* verilator lint_on UNUSEDSIGNAL */
      reg grant_write;
      reg grant_read;
      reg [EL_CTX_MASK_W-1:0] grant_mask;
      reg [EL_CTX_W-1:0] grant_data;
      always @* begin
        grant_flow  = int_flow;
        grant_write = 1'b0;
        grant_read  = 1'b0;
        grant_mask  = {EL_CTX_MASK_W{1'b1}};
        grant_data  = {EL_CTX_W{1'b0}};
        if (bank_grant[EL_FC_REQ_TCP]) begin
          grant_flow = tcp_ctx_flow;
          grant_write = 1'b1;
          grant_read = 1'b1;
          // A new epoch takes el_tcp's ACT byte too. A drop record of the old
          // epoch can land after el_tcp read the context and before this
          // write, and el_tcp writes only the bytes it changed.
          grant_mask  = tcp_ctx_mask | ((|(tcp_ctx_mask & EL_FC_EPOCH_MASK)) ? EL_FC_ACT_MASK : 64'd0);
          grant_data = tcp_ctx_data;
        end else if (bank_grant[EL_FC_REQ_DISP]) begin
          grant_flow  = disp_ctx_flow;
          grant_write = disp_ctx_write;
          grant_read  = 1'b1;
          grant_mask  = disp_ctx_mask;
          grant_data  = disp_ctx_data;
        end else if (bank_grant[EL_FC_REQ_ACT]) begin
          grant_flow  = act_ctx_flow;
          grant_write = 1'b1;
          grant_read  = 1'b1;
          grant_mask  = act_ctx_mask;
          grant_data  = act_ctx_data;
        end else if (bank_grant[EL_FC_REQ_INT]) begin
          grant_flow  = int_flow;
          grant_write = int_source_read;
          grant_read  = !int_source_read;
        end
      end

      wire [BANK_ADDR_W-1:0] grant_addr = bank_addr_of(grant_flow);

      // A drop record, and an el_tcp write of a DROPSEQ word, is compared with
      // the stored mark in a cycle of its own before its write half.
      wire grant_compare = bank_grant[EL_FC_REQ_ACT] ? act_ctx_record :
          (bank_grant[EL_FC_REQ_TCP] && (|(tcp_ctx_mask & EL_FC_DROP_MASK)));

      // A client write marks the way dirty and an install sets the flag of
      // its source; the flag is written only where the bank word is written.
      reg [BANK_WORDS-1:0] dirty_bits;
      always @(posedge clk) begin
        if ((|bank_grant) && grant_write) begin
          dirty_bits[grant_addr] <= bank_grant[EL_FC_REQ_INT] ? install_dirty : 1'b1;
        end
      end
      assign bank_dirty[bank_index] = dirty_bits[grant_addr];

      // RAM port: write half has the port, else the granted read
      wire [EL_CTX_W-1:0] ram_rdata;
      wire [EL_CTX_W-1:0] ram_merge;

      // Mark compare
      // The new DROPSEQ of each direction is compared with the stored one
      // in serial arithmetic. The 32-bit compare does not fit between the
      // bank read and the merge, so the halves are compared in the hold
      // cycle from the held read data and joined in the write half.
      reg [1:0] cmp_borrow;
      reg [1:0] cmp_sign;
      reg [1:0] cmp_equal;
      reg [1:0] cmp_half;
      wire [1:0] mark_before;

      genvar dir_index;
      for (dir_index = 0; dir_index < 2; dir_index = dir_index + 1) begin : g_dir
        localparam integer SEQ_LSB = (dir_index == 0) ? EL_CTX_DROPSEQ0_LSB : EL_CTX_DROPSEQ1_LSB;
        wire [31:0] new_seq = wb_data[bank_index][SEQ_LSB+:32];
        wire [31:0] old_seq = ram_rdata[SEQ_LSB+:32];
        // only the sign of the high difference is used
        /* verilator lint_off UNUSEDSIGNAL */
        wire [15:0] high_diff = new_seq[31:16] - old_seq[31:16];
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          if (wb_hold[bank_index]) begin
            cmp_borrow[dir_index] <= (new_seq[15:0] < old_seq[15:0]);
            cmp_sign[dir_index]   <= high_diff[15];
            cmp_equal[dir_index]  <= (new_seq[31:16] == old_seq[31:16]);
            cmp_half[dir_index]   <= (new_seq[31:16] == {~old_seq[31], old_seq[30:16]});
          end
        end

        // a borrow from the low half turns a high difference of 0 negative
        // and one of 0x8000 positive
        assign mark_before[dir_index] = cmp_borrow[dir_index] ?
            (cmp_equal[dir_index] || (cmp_sign[dir_index] && !cmp_half[dir_index])) :
            cmp_sign[dir_index];
      end

      // Drop records: an el_act record of another epoch is discarded, its
      // action bits are added to the stored ones, and a direction's DROPSEQ
      // is written while no drop of that direction is recorded or when it
      // lies before the recorded mark, so the earliest mark stays. el_tcp's
      // DROPSEQ bytes yield to a recorded rule drop by the same compare;
      // el_tcp sets a mark only while it sees none, so this applies only
      // when a record landed after el_tcp read the context.
      wire [7:0] old_act = ram_rdata[EL_CTX_ACT_LSB+:8];
      wire [7:0] new_act = wb_mask[bank_index][EL_FC_ACT_BYTE] ?
          wb_data[bank_index][EL_CTX_ACT_LSB+:8] : old_act;
      wire epoch_same = (ram_rdata[EL_CTX_EPOCH_LSB+:EL_EPOCH_W] == wb_epoch[bank_index]);
      wire marked0 = old_act[EL_CTXA_DROPV0] || ram_rdata[EL_CTX_TCP0_LSB+EL_TCPS_DROPV];
      wire marked1 = old_act[EL_CTXA_DROPV1] || ram_rdata[EL_CTX_TCP1_LSB+EL_TCPS_DROPV];
      wire tcp_keep0 = wb_tcp[bank_index] && new_act[EL_CTXA_DROPV0] && !mark_before[0];
      wire tcp_keep1 = wb_tcp[bank_index] && new_act[EL_CTXA_DROPV1] && !mark_before[1];
      wire record_keep0 = wb_record[bank_index] && marked0 && !mark_before[0];
      wire record_keep1 = wb_record[bank_index] && marked1 && !mark_before[1];
      wire record_drop = wb_record[bank_index] && !epoch_same;
      wire [EL_CTX_MASK_W-1:0] apply_mask = record_drop ? {EL_CTX_MASK_W{1'b0}} :
          (wb_mask[bank_index] & ~((tcp_keep0 || record_keep0) ? EL_FC_DROP0_MASK : 64'd0) &
           ~((tcp_keep1 || record_keep1) ? EL_FC_DROP1_MASK : 64'd0));
      reg [EL_CTX_W-1:0] apply_data;
      always @* begin
        apply_data = wb_data[bank_index];
        if (wb_record[bank_index]) begin
          apply_data[EL_CTX_ACT_LSB+:8] = old_act | wb_data[bank_index][EL_CTX_ACT_LSB+:8];
        end
      end

      assign bank_apply_mask[bank_index*EL_CTX_MASK_W+:EL_CTX_MASK_W] = apply_mask;
      assign bank_apply_data[bank_index*EL_CTX_W+:EL_CTX_W] = apply_data;

      genvar byte_index;
      for (byte_index = 0; byte_index < EL_CTX_MASK_W; byte_index = byte_index + 1) begin : g_byte
        assign ram_merge[byte_index*8+:8] = apply_mask[byte_index] ?
            apply_data[byte_index*8+:8] :
            (wb_install[bank_index] ? source_rdata[byte_index*8+:8] :
                                      ram_rdata[byte_index*8+:8]);
      end

      reg [EL_CTX_W-1:0] ram_wdata;
      always @* begin
        ram_wdata = ram_merge;
        if (wb_install[bank_index]) begin
          ram_wdata = stamped(ram_wdata, {HOLD_W{1'b0}});
          ram_wdata[EL_CTX_SLOT_LSB+:SLOT_W] = ib_slot;
        end
      end

      el_ram_sp #(
          .WIDTH(EL_CTX_W),
          .DEPTH(BANK_WORDS)
      ) u_ram (
          .clk  (clk),
          .en   (wb_pending[bank_index] || (grant_read && |bank_grant)),
          .we   (wb_pending[bank_index]),
          .addr (wb_pending[bank_index] ? wb_addr[bank_index] : grant_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      assign bank_rdata[bank_index*EL_CTX_W+:EL_CTX_W] = ram_rdata;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_pending[bank_index] <= 1'b0;
          wb_hold[bank_index]    <= 1'b0;
          wb_install[bank_index] <= 1'b0;
          wb_tcp[bank_index]     <= 1'b0;
          wb_record[bank_index]  <= 1'b0;
        end else if (wb_hold[bank_index]) begin
          wb_pending[bank_index] <= 1'b1;
          wb_hold[bank_index]    <= 1'b0;
        end else begin
          wb_pending[bank_index] <= (|bank_grant) && grant_write && !grant_compare;
          wb_hold[bank_index]    <= (|bank_grant) && grant_compare;
          wb_install[bank_index] <= bank_grant[EL_FC_REQ_INT] && int_source_read;
          wb_tcp[bank_index]     <= bank_grant[EL_FC_REQ_TCP];
          wb_record[bank_index]  <= bank_grant[EL_FC_REQ_ACT] && act_ctx_record;
        end
      end

      always @(posedge clk) begin
        if (|bank_grant) begin
          wb_mask[bank_index]  <= bank_grant[EL_FC_REQ_INT] ? {EL_CTX_MASK_W{1'b0}} : grant_mask;
          wb_data[bank_index]  <= grant_data;
          wb_epoch[bank_index] <= act_ctx_epoch;
          wb_addr[bank_index]  <= grant_addr;
        end
      end
    end
  endgenerate

  assign tcp_ctx_ready  = |bank_tcp_grant;
  assign disp_ctx_ready = |bank_disp_grant;
  assign act_ctx_ready  = |bank_act_grant;

  // ==========================================================================
  // Fill and victim data
  // ==========================================================================
  wire source_from_victim = head_from_victim;
  wire victim_read_int = (main_granted && int_source_read && source_from_victim) || head_copy;
  reg [MISS_W-1:0] copy_miss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_pending <= 1'b0;
    end else begin
      copy_pending <= head_copy;
    end
  end

  always @(posedge clk) begin
    copy_miss <= head_src;
  end
  wire [EL_CTX_W-1:0] miss_rdata;
  wire [EL_CTX_W-1:0] victim_raw;
  wire [EL_CTX_W-1:0] victim_rdata;
  reg source_victim_s1;

  el_ram_1r1w #(
      .WIDTH(EL_CTX_W),
      .DEPTH(MISSES)
  ) u_fill_ram (
      .clk  (clk),
      .re   (int_granted && int_source_read && !source_from_victim),
      .raddr(head_src),
      .rdata(miss_rdata),
      .we   (fill_we || copy_pending),
      .waddr(copy_pending ? copy_miss : fill_miss),
      .wdata(copy_pending ? victim_rdata : fill_ctx)
  );

  // evicted context lands in the victim entry one cycle after its read
  reg ib_evict_data;
  reg ib_dirty;
  wire [EL_CTX_W-1:0] ib_rdata = bank_rdata[ib_bank*EL_CTX_W+:EL_CTX_W];

  el_ram_1r1w #(
      .WIDTH(EL_CTX_W),
      .DEPTH(VICTIMS)
  ) u_victim_ram (
      .clk(clk),
      .re(victim_read_int || wb_read),
      .raddr(victim_read_int ? (head_copy ? head_victim : head_src[VICTIM_W-1:0]) : wb_victim),
      .rdata(victim_raw),
      .we(ib_evict_data),
      .waddr(ib_victim),
      .wdata(ib_rdata)
  );

  assign wb_grant = wb_read && !victim_read_int;
  assign wb_ctx   = victim_rdata;

  // ==========================================================================
  // Timer entries of the victims
  // ==========================================================================
  // Every context read from a victim entry carries the entry index decided
  // for it, so a write-back leaves it in the table and a take-back brings it
  // back on chip. A victim given a new entry is written back even if clean.
  reg [  HOLD_W-1:0] victim_stamp       [0:VICTIMS-1];
  reg [ VICTIMS-1:0] victim_evict_dirty;
  reg [VICTIM_W-1:0] victim_read_s1;

  always @(posedge clk) begin
    if (victim_read_int || wb_read) begin
      victim_read_s1 <= victim_read_int ? (head_copy ? head_victim : head_src[VICTIM_W-1:0]) :
          wb_victim;
    end
    if (stamp_valid) victim_stamp[stamp_victim] <= stamp_index;
    if (ib_evict_data) victim_evict_dirty[ib_victim] <= ib_dirty;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_undecided <= {VICTIMS{1'b0}};
    end else begin
      if (stamp_valid) victim_undecided[stamp_victim] <= 1'b0;
      if (main_granted && head_evict_now) victim_undecided[head_victim] <= 1'b1;
    end
  end

  assign victim_rdata = stamped(victim_raw, victim_stamp[victim_read_s1]);
  // the timer index of a way is read with its context by an eviction or a
  // sweep step, which share the port
  assign index_read_valid = ib_evict_data || (ib_valid && (ib_kind == EL_FCC_SWEEP));
  assign index_read_flow = ib_flow;
  assign install_stamp = stamp_of(source_rdata);
  assign source_rdata = source_victim_s1 ? victim_rdata : miss_rdata;

  // ==========================================================================
  // Read data return
  // ==========================================================================
  reg [EL_FC_BANK_W-1:0] disp_bank_s1;
  integer grant_scan;
  reg [EL_FC_BANK_W-1:0] int_grant_bank;
  always @* begin
    int_grant_bank = {EL_FC_BANK_W{1'b0}};
    for (grant_scan = 0; grant_scan < EL_FC_BANKS; grant_scan = grant_scan + 1) begin
      if (bank_int_grant[grant_scan]) int_grant_bank = grant_scan[EL_FC_BANK_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ib_valid           <= 1'b0;
      install_valid      <= 1'b0;
      ib_rsm             <= 1'b0;
      ib_evict_data      <= 1'b0;
      disp_ctx_rvalid    <= 1'b0;
      victim_ready_valid <= 1'b0;
      victim_lent_clear  <= 1'b0;
      fill_read          <= 1'b0;
      sweep_valid        <= 1'b0;
      evict_valid        <= 1'b0;
      out_push           <= 1'b0;
      rsm_out_push       <= 1'b0;
    end else begin
      ib_valid           <= int_granted;
      install_valid      <= main_granted && int_source_read;
      ib_rsm             <= int_granted && int_rsm;
      ib_evict_data      <= main_granted && head_evict_now;
      disp_ctx_rvalid    <= disp_ctx_valid && disp_ctx_ready && !disp_ctx_write;
      victim_ready_valid <= stamp_valid;
      victim_lent_clear  <= victim_read_int;
      fill_read          <= int_granted && int_source_read && !source_from_victim;
      sweep_valid        <= ib_valid && (ib_kind == EL_FCC_SWEEP);
      evict_valid        <= ib_evict_data;
      out_push           <= direct_go || ib_deliver;
      rsm_out_push       <= ib_valid && ib_rsm;
    end
  end

  always @(posedge clk) begin
    if (disp_ctx_valid && disp_ctx_ready) begin
      disp_bank_s1 <= disp_bank;
    end
    if (int_granted) begin
      ib_kind          <= int_rsm ? EL_FCC_DELIVER : int_sweep ? EL_FCC_SWEEP : head_kind;
      ib_bank          <= int_grant_bank;
      ib_flow          <= int_flow;
      ib_status        <= int_rsm ? EL_LKS_HIT : head_status;
      ib_pkt           <= int_rsm ? rsmq_pkt : head_pkt;
      ib_victim        <= head_victim;
      ib_slot          <= head_slot;
      ib_fp            <= int_sweep ? sweepq_fp[0] : head_fp;
      source_victim_s1 <= source_from_victim;
    end
    install_flow       <= head_flow;
    victim_ready_index <= stamp_victim;
    victim_ready_dirty <= victim_evict_dirty[stamp_victim] || stamp_dirty;
    if (main_granted && head_evict_now) ib_dirty <= bank_dirty[int_grant_bank];
    victim_lent_index <= head_copy ? head_victim : head_src[VICTIM_W-1:0];
    fill_read_index   <= head_src;
    sweep_flow        <= ib_flow;
    evict_victim      <= ib_victim;
    sweep_fp          <= ib_fp;
    // an untracked delivery carries the cause of a FULL, or zero, as its flow
    if (direct_go) begin
      out_word <= {head_status, {EL_CTX_W{1'b0}}, head_flow, head_pkt};
    end else if (ib_valid) begin
      out_word <= {ib_status, ib_rdata, ib_flow, ib_pkt};
    end
    if (ib_valid) begin
      rsm_out_word <= {EL_LKS_HIT, ib_rdata, ib_flow, ib_pkt};
    end
  end

  // ==========================================================================
  // Delivery queues
  // ==========================================================================
  // A delivery waits in its queue until el_tcp takes it, which can be long
  // while el_tcp holds packet records back. Every client write that reaches
  // the bank word of a queued delivery is therefore merged into its copy, so
  // the context el_tcp takes is the bank's at that time; el_tcp covers only
  // its own writes that are still on their way. The bytes merged are those
  // the write half applies, after the drop-record rules.
  function automatic [OUT_W-1:0] forward_word;
    input [OUT_W-1:0] word;
    reg [FLOW_W-1:0] flow;
    reg [EL_LKS_W-1:0] status;
    reg [EL_FC_BANK_W-1:0] bank;
    reg [BANK_ADDR_W-1:0] addr;
    integer byte_index;
    begin
      forward_word = word;
      flow = word[EL_PKT_W+:FLOW_W];
      status = word[EL_PKT_W+FLOW_W+EL_CTX_W+:EL_LKS_W];
      bank = bank_of(flow);
      addr = bank_addr_of(flow);
      if (((status == EL_LKS_HIT) || (status == EL_LKS_NEW)) && wb_pending[bank] &&
          !wb_install[bank] && (wb_addr[bank] == addr)) begin
        for (byte_index = 0; byte_index < EL_CTX_MASK_W; byte_index = byte_index + 1) begin
          if (bank_apply_mask[bank*EL_CTX_MASK_W+byte_index]) begin
            forward_word[EL_PKT_W+FLOW_W+byte_index*8+:8] =
                bank_apply_data[bank*EL_CTX_W+byte_index*8+:8];
          end
        end
      end
    end
  endfunction

  // queue 0: command queue deliveries, queue 1: el_rsm records
  wire [        1:0] queue_push = {rsm_out_push, out_push};
  wire [2*OUT_W-1:0] queue_word = {rsm_out_word, out_word};
  wire [        1:0] queue_pop = {tcp_rsm_valid && tcp_rsm_ready, tcp_valid && tcp_ready};
  wire [        1:0] queue_valid;
  wire [        1:0] queue_in_ready;
  wire [        3:0] queue_count;
  wire [2*OUT_W-1:0] queue_head;

  genvar queue_index;
  generate
    for (queue_index = 0; queue_index < 2; queue_index = queue_index + 1) begin : g_queue
      reg  [      1:0] slot_valid;
      reg  [OUT_W-1:0] slot_word                                                       [0:1];
      wire             push = queue_push[queue_index];
      wire             pop = queue_pop[queue_index];
      wire [OUT_W-1:0] forward_in = forward_word(queue_word[queue_index*OUT_W+:OUT_W]);
      wire [OUT_W-1:0] forward_head = forward_word(slot_word[0]);
      wire [OUT_W-1:0] forward_next = forward_word(slot_word[1]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_valid <= 2'b00;
        end else if (pop && !push) begin
          slot_valid <= {1'b0, slot_valid[1]};
        end else if (push && !pop) begin
          slot_valid <= {slot_valid[0], 1'b1};
        end
      end

      always @(posedge clk) begin
        if (pop) begin
          slot_word[0] <= slot_valid[1] ? forward_next : forward_in;
          slot_word[1] <= forward_in;
        end else begin
          slot_word[0] <= slot_valid[0] ? forward_head : forward_in;
          slot_word[1] <= slot_valid[1] ? forward_next : forward_in;
        end
      end

      assign queue_valid[queue_index] = slot_valid[0];
      assign queue_in_ready[queue_index] = !slot_valid[1];
      assign queue_count[queue_index*2+:2] = {slot_valid[1], slot_valid[0] && !slot_valid[1]};
      assign queue_head[queue_index*OUT_W+:OUT_W] = slot_word[0];
    end
  endgenerate

  assign out_valid        = queue_valid[0];
  assign out_in_ready     = queue_in_ready[0];
  assign out_count        = queue_count[0+:2];
  assign out_head         = queue_head[0+:OUT_W];
  assign rsm_out_valid    = queue_valid[1];
  assign rsm_out_in_ready = queue_in_ready[1];
  assign rsm_out_count    = queue_count[2+:2];
  assign rsm_out_head     = queue_head[OUT_W+:OUT_W];

  reg [EL_CTX_W-1:0] sweep_rdata;
  always @(posedge clk) begin
    if (ib_valid) sweep_rdata <= ib_rdata;
  end
  assign sweep_ctx = sweep_rdata;
  assign copy_busy = copy_pending;
  assign disp_ctx_rdata = bank_rdata[disp_bank_s1*EL_CTX_W+:EL_CTX_W];

  // ==========================================================================
  // Delivery read, seen by the testbench and the checker
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire dlv_read_fire = int_granted && (int_rsm || (!int_sweep && (head_kind == EL_FCC_DELIVER)));
  wire [EL_PKT_W-1:0] dlv_read_pkt = int_rsm ? rsmq_pkt : head_pkt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = !cmdq_valid && !rsmq_valid && !(|sweepq_valid) && !ib_valid && !out_valid && !rsm_out_valid &&
      !out_push && !rsm_out_push && !(|wb_pending) && !(|wb_hold) && !(|victim_undecided) &&
      !victim_ready_valid;

endmodule
