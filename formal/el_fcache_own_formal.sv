// ============================================================================
// el_fcache_own_formal.sv : proof harness for flow-context ownership
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_own_formal #(
    parameter int MISSES   = 3,
    parameter int PARKS    = 1,
    parameter int VICTIMS  = 2,
    parameter int NODES    = 4,
    parameter int WAYS     = 2,
    parameter int SET_W    = 2,
    parameter int FP_W     = 4,
    parameter int SLOT_W   = 2,
    parameter int KEY_W    = FP_W + 2,
    parameter int BUCKET_W = 1,
    parameter int DELETES  = 2,
    // sets that lookups, probes and AGE_LOAD name, counted from set 0
    parameter int SETS_USED = 2,
    parameter int OWNERS   = MISSES + PARKS,
    parameter int OWNER_W  = $clog2(OWNERS),
    parameter int MISS_W   = (MISSES > 1) ? $clog2(MISSES) : 1,
    parameter int VICTIM_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter int NODE_W   = $clog2(NODES),
    parameter int COUNT_W  = $clog2(NODES + 1),
    parameter int WAY_W    = $clog2(WAYS),
    parameter int FLOW_W   = SET_W + WAY_W,
    parameter bit REACH    = 0,
    parameter bit COVER    = 0,
    parameter int SETS     = 1 << SET_W,
    parameter int FLOWS    = 1 << FLOW_W
) (
    input logic clk,
    input logic rst_n,

    // el_fkey lookups and el_ftbl AGE_LOAD
    input logic              fkey_valid,
    input logic              fkey_create,
    input logic              fkey_udp,
    input logic [FP_W-1:0]   fkey_fp,
    input logic [       1:0] fkey_key_low,
    input logic              age_valid,
    input logic [FP_W-1:0]   age_fp,
    input logic [       1:0] age_key_low,
    input logic              age_hold,

    // el_tcp side
    input logic              tcp_ready,
    input logic              tcp_rsm_ready,
    input logic              tcp_op_valid,
    input logic [       2:0] tcp_op,
    input logic [FLOW_W-1:0] tcp_op_flow,
    input logic              tcp_ctx_valid,
    input logic [FLOW_W-1:0] tcp_ctx_flow,

    // el_ftbl side
    input logic                     req_ready,
    input logic                     rsp_valid,
    input logic [EL_FTQ_KIND_W-1:0] rsp_kind,
    input logic [ EL_FTQ_TAG_W-1:0] rsp_tag,
    input logic [     EL_LKS_W-1:0] rsp_status,
    input logic [       SLOT_W-1:0] rsp_slot,
    input logic                     probe_valid,
    input logic [         FP_W-1:0] probe_fp,
    input logic [       SLOT_W-1:0] probe_slot,

    // configuration and time
    input logic [EL_TIME_W-1:0] cfg_hold_timeout,
    input logic [EL_TIME_W-1:0] cfg_idle_timeout,
    input logic [         15:0] cfg_sweep_rate,
    input logic [EL_TIME_W-1:0] now
);

  localparam int FP_HI_W = FP_W - SET_W;

  // Tag way word at the instance widths, as el_fcache_defs.vh and el_fcache_tags
  localparam int FCT_FP_LSB = EL_FCT_OWNER_LSB + OWNER_W;
  localparam int FCT_W = EL_FCT_W + (OWNER_W - EL_FC_OWNER_W) + (FP_HI_W - EL_FC_FP_HI_W) +
      (SLOT_W - EL_SLOT_W);
  localparam int SET_WORD_W = WAYS * FCT_W + 2 * WAYS;

  // Reset in the first cycle
  logic formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                     fkey_ready;
  logic                     age_ready;
  logic                     rsm_ready;
  logic                     tcp_valid;
  logic [     EL_PKT_W-1:0] tcp_pkt;
  logic [       FLOW_W-1:0] tcp_flow;
  logic [     EL_CTX_W-1:0] tcp_ctx;
  logic [     EL_LKS_W-1:0] tcp_status;
  logic                     tcp_rsm_valid;
  logic [     EL_PKT_W-1:0] tcp_rsm_pkt;
  logic [       FLOW_W-1:0] tcp_rsm_flow;
  logic [     EL_CTX_W-1:0] tcp_rsm_ctx;
  logic                     tcp_ctx_ready;
  logic                     disp_ctx_ready;
  logic                     disp_ctx_rvalid;
  logic [     EL_CTX_W-1:0] disp_ctx_rdata;
  logic                     act_ctx_ready;
  logic                     tcp_op_ready;
  logic                     disp_op_ready;
  logic                     rsm_op_ready;
  logic                     pbuf_unpin_ready;
  logic                     req_valid;
  logic [EL_FTQ_KIND_W-1:0] req_kind;
  logic [ EL_FTQ_TAG_W-1:0] req_tag;
  logic [        KEY_W-1:0] req_key;
  logic [     BUCKET_W-1:0] req_bucket1;
  logic [     BUCKET_W-1:0] req_bucket2;
  logic [         FP_W-1:0] req_fp;
  logic                     req_create;
  logic [       SLOT_W-1:0] req_slot;
  logic [     EL_CTX_W-1:0] req_ctx;
  logic                     rsp_ready;
  logic                     probe_ready;
  logic                     probe_rvalid;
  logic                     probe_hit;
  logic                     install_valid;
  logic [       FLOW_W-1:0] install_flow;
  logic [              2:0] cnt_inc;
  logic                     idle;

  // Packet records carry only the create flags, and keys only two free bits
  // beside the fingerprint, so that two flows can share a fingerprint.
  logic [     EL_PKT_W-1:0] fkey_pkt;
  logic [        KEY_W-1:0] fkey_key;
  logic [        KEY_W-1:0] age_key;

  always_comb begin
    fkey_pkt = '0;
    fkey_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_SYN] = fkey_create;
    fkey_pkt[EL_PKT_UDP_LSB] = fkey_udp;
    fkey_key = KEY_W'({fkey_key_low, fkey_fp});
    age_key = KEY_W'({age_key_low, age_fp});
  end

  el_fcache #(
      .MISSES  (MISSES),
      .PARKS   (PARKS),
      .OWNERS  (OWNERS),
      .VICTIMS (VICTIMS),
      .NODES   (NODES),
      .OWNER_W (OWNER_W),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .NODE_W  (NODE_W),
      .COUNT_W (COUNT_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W),
      .DELETES (DELETES),
      .HOLDS   (16),
      .HOLD_W  (4),
      .FLOW_W  (FLOW_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fkey_valid      (fkey_valid),
      .fkey_ready      (fkey_ready),
      .fkey_pkt        (fkey_pkt),
      .fkey_key        (fkey_key),
      .fkey_bucket1    ('0),
      .fkey_bucket2    ('0),
      .fkey_fp         (fkey_fp),
      .rsm_valid       (1'b0),
      .rsm_ready       (rsm_ready),
      .rsm_pkt         ('0),
      .rsm_flow        ('0),
      .tcp_valid       (tcp_valid),
      .tcp_ready       (tcp_ready),
      .tcp_pkt         (tcp_pkt),
      .tcp_flow        (tcp_flow),
      .tcp_ctx         (tcp_ctx),
      .tcp_status      (tcp_status),
      .tcp_rsm_valid   (tcp_rsm_valid),
      .tcp_rsm_ready   (tcp_rsm_ready),
      .tcp_rsm_pkt     (tcp_rsm_pkt),
      .tcp_rsm_flow    (tcp_rsm_flow),
      .tcp_rsm_ctx     (tcp_rsm_ctx),
      .tcp_ctx_valid   (tcp_ctx_valid),
      .tcp_ctx_ready   (tcp_ctx_ready),
      .tcp_ctx_flow    (tcp_ctx_flow),
      .tcp_ctx_mask    (EL_CTX_MASK_W'(1)),
      .tcp_ctx_data    ('0),
      .disp_ctx_valid  (1'b0),
      .disp_ctx_ready  (disp_ctx_ready),
      .disp_ctx_write  (1'b0),
      .disp_ctx_flow   ('0),
      .disp_ctx_mask   ('0),
      .disp_ctx_data   ('0),
      .disp_ctx_rvalid (disp_ctx_rvalid),
      .disp_ctx_rdata  (disp_ctx_rdata),
      .act_ctx_valid   (1'b0),
      .act_ctx_ready   (act_ctx_ready),
      .act_ctx_record  (1'b0),
      .act_ctx_flow    ('0),
      .act_ctx_epoch   ('0),
      .act_ctx_mask    ('0),
      .act_ctx_data    ('0),
      .tcp_op_valid    (tcp_op_valid),
      .tcp_op_ready    (tcp_op_ready),
      .tcp_op          (tcp_op),
      .tcp_op_flow     (tcp_op_flow),
      .disp_op_valid   (1'b0),
      .disp_op_ready   (disp_op_ready),
      .disp_op         ('0),
      .disp_op_flow    ('0),
      .rsm_op_valid    (1'b0),
      .rsm_op_ready    (rsm_op_ready),
      .rsm_op          ('0),
      .rsm_op_flow     ('0),
      .pbuf_unpin_valid(1'b0),
      .pbuf_unpin_ready(pbuf_unpin_ready),
      .pbuf_unpin_flow ('0),
      .ftbl_req_valid  (req_valid),
      .ftbl_req_ready  (req_ready),
      .ftbl_req_kind   (req_kind),
      .ftbl_req_tag    (req_tag),
      .ftbl_req_key    (req_key),
      .ftbl_req_bucket1(req_bucket1),
      .ftbl_req_bucket2(req_bucket2),
      .ftbl_req_fp     (req_fp),
      .ftbl_req_create (req_create),
      .ftbl_req_slot   (req_slot),
      .ftbl_req_ctx    (req_ctx),
      .ftbl_rsp_valid  (rsp_valid),
      .ftbl_rsp_ready  (rsp_ready),
      .ftbl_rsp_kind   (rsp_kind),
      .ftbl_rsp_tag    (rsp_tag),
      .ftbl_rsp_status (rsp_status),
      .ftbl_rsp_slot   (rsp_slot),
      .ftbl_rsp_ctx    ('0),
      .ftbl_probe_valid(probe_valid),
      .ftbl_probe_ready(probe_ready),
      .ftbl_probe_fp   (probe_fp),
      .ftbl_probe_slot (probe_slot),
      .ftbl_probe_rvalid(probe_rvalid),
      .ftbl_probe_hit  (probe_hit),
      .ftbl_age_valid  (age_valid),
      .ftbl_age_ready  (age_ready),
      .ftbl_age_key    (age_key),
      .ftbl_age_bucket1('0),
      .ftbl_age_bucket2('0),
      .ftbl_age_fp     (age_fp),
      .ftbl_age_hold   (age_hold),
      .ftbl_age_dir    (1'b0),
      .ftbl_age_aux    ('0),
      .ftbl_hold_valid (),
      .ftbl_hold_ready (1'b1),
      .ftbl_hold_slot  (),
      .ftbl_hold_dir   (),
      .ftbl_hold_aux   (),
      .rsm_hold_waiting(1'b0),
      .tcp_holds_queued(1'b0),
      .cfg_hold_timeout(cfg_hold_timeout),
      .cfg_idle_timeout(cfg_idle_timeout),
      .cfg_sweep_rate  (cfg_sweep_rate),
      .quiesce         (1'b0),
      .tick            (1'b0),
      .now             (now),
      .install_valid   (install_valid),
      .install_flow    (install_flow),
      .cnt_inc         (cnt_inc),
      .idle            (idle)
  );

  // ==========================================================================
  // Input channels
  // ==========================================================================
  // A channel holds its transfer until it is taken, and configuration holds.
  logic              fkey_wait;
  logic              age_wait;
  logic              probe_wait;
  logic              op_wait;
  logic              ctx_wait;
  logic              rsp_wait;
  logic [FP_W+4-1:0] fkey_last;
  logic [FP_W+3-1:0] age_last;
  logic [FP_W+SLOT_W-1:0] probe_last;
  logic [FLOW_W+3-1:0] op_last;
  logic [FLOW_W-1:0] ctx_last;
  logic [EL_FTQ_KIND_W+EL_FTQ_TAG_W+EL_LKS_W+SLOT_W-1:0] rsp_last;
  logic [EL_TIME_W*2+16-1:0] cfg_last;

  always_ff @(posedge clk) begin
    fkey_wait  <= rst_n && fkey_valid && !fkey_ready;
    age_wait   <= rst_n && age_valid && !age_ready;
    probe_wait <= rst_n && probe_valid && !probe_ready;
    op_wait    <= rst_n && tcp_op_valid && !tcp_op_ready;
    ctx_wait   <= rst_n && tcp_ctx_valid && !tcp_ctx_ready;
    rsp_wait   <= rst_n && rsp_valid && !rsp_ready;
    fkey_last  <= {fkey_create, fkey_udp, fkey_key_low, fkey_fp};
    age_last   <= {age_hold, age_key_low, age_fp};
    probe_last <= {probe_slot, probe_fp};
    op_last    <= {tcp_op, tcp_op_flow};
    ctx_last   <= tcp_ctx_flow;
    rsp_last   <= {rsp_slot, rsp_status, rsp_tag, rsp_kind};
    cfg_last   <= {cfg_sweep_rate, cfg_idle_timeout, cfg_hold_timeout};
  end

  always_comb begin
    if (fkey_wait) assume (fkey_valid && ({fkey_create, fkey_udp, fkey_key_low, fkey_fp} == fkey_last));
    if (age_wait) assume (age_valid && ({age_hold, age_key_low, age_fp} == age_last));
    if (probe_wait) assume (probe_valid && ({probe_slot, probe_fp} == probe_last));
    if (op_wait) assume (tcp_op_valid && ({tcp_op, tcp_op_flow} == op_last));
    if (ctx_wait) assume (tcp_ctx_valid && (tcp_ctx_flow == ctx_last));
    if (rsp_wait) assume (rsp_valid && ({rsp_slot, rsp_status, rsp_tag, rsp_kind} == rsp_last));
    if (formal_started && rst_n) assume ({cfg_sweep_rate, cfg_idle_timeout, cfg_hold_timeout} == cfg_last);
  end

  // Flows are named in the sets in use only
  always_comb begin
    assume (int'(fkey_fp[SET_W-1:0]) < SETS_USED);
    assume (int'(age_fp[SET_W-1:0]) < SETS_USED);
    assume (int'(probe_fp[SET_W-1:0]) < SETS_USED);
  end

  // ==========================================================================
  // el_tcp: pins, park and close by the handles it holds
  // ==========================================================================
  // Every tracked delivery brings el_tcp one pin of its handle. It unpins,
  // writes, parks, closes or reopens only a handle on which it holds a pin,
  // unparks only what it parked, and reopens only what it closed.
  logic [2:0] tcp_pins   [FLOWS];
  logic       tcp_parked [FLOWS];
  logic       tcp_closed [FLOWS];

  wire tcp_take = tcp_valid && tcp_ready &&
      ((tcp_status == EL_LKS_HIT) || (tcp_status == EL_LKS_NEW));
  wire op_take = tcp_op_valid && tcp_op_ready;

  for (genvar flow = 0; flow < FLOWS; flow++) begin : g_tcp_flow
    wire pin = tcp_take && (tcp_flow == FLOW_W'(flow));
    wire unpin = op_take && (tcp_op_flow == FLOW_W'(flow)) && (tcp_op == EL_FCOP_UNPIN);
    wire [2:0] pins_next = tcp_pins[flow] + 3'(pin) - 3'(unpin);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tcp_pins[flow]   <= '0;
        tcp_parked[flow] <= 1'b0;
        tcp_closed[flow] <= 1'b0;
      end else begin
        tcp_pins[flow] <= pins_next;
        if (op_take && (tcp_op_flow == FLOW_W'(flow))) begin
          if (tcp_op == EL_FCOP_PARK) tcp_parked[flow] <= 1'b1;
          if (tcp_op == EL_FCOP_UNPARK) tcp_parked[flow] <= 1'b0;
          if ((tcp_op == EL_FCOP_CLOSE) || (tcp_op == EL_FCOP_AGE)) tcp_closed[flow] <= 1'b1;
          if (tcp_op == EL_FCOP_REOPEN) tcp_closed[flow] <= 1'b0;
        end
        if (pins_next == 3'd0) tcp_closed[flow] <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (!tcp_valid || !tcp_ready || (tcp_pins[tcp_flow] != 3'd7));
    if (tcp_ctx_valid) assume (tcp_pins[tcp_ctx_flow] != 3'd0);
    if (tcp_op_valid) begin
      assume (tcp_op != EL_FCOP_PIN);
      if (tcp_op == EL_FCOP_UNPARK) assume (tcp_parked[tcp_op_flow]);
      else assume (tcp_pins[tcp_op_flow] != 3'd0);
      if (tcp_op == EL_FCOP_PARK) assume (!tcp_parked[tcp_op_flow]);
      if (tcp_op == EL_FCOP_REOPEN) assume (tcp_closed[tcp_op_flow]);
      assume (tcp_op <= EL_FCOP_AGE);
    end
  end

  // ==========================================================================
  // el_ftbl: each request answered once, in any order
  // ==========================================================================
  logic [MISSES-1:0] lookup_open;
  logic [VICTIMS-1:0] write_open;
  logic [FLOWS-1:0] delete_open;

  wire req_take = req_valid && req_ready;
  wire rsp_take = rsp_valid && rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open <= '0;
      write_open  <= '0;
      delete_open <= '0;
    end else begin
      for (int entry = 0; entry < MISSES; entry++) begin
        if (rsp_take && (rsp_kind == EL_FTQ_LOOKUP) && (int'(rsp_tag) == entry))
          lookup_open[entry] <= 1'b0;
        if (req_take && (req_kind == EL_FTQ_LOOKUP) && (int'(req_tag) == entry))
          lookup_open[entry] <= 1'b1;
      end
      for (int entry = 0; entry < VICTIMS; entry++) begin
        if (rsp_take && (rsp_kind == EL_FTQ_WRITE) && (int'(rsp_tag) == entry))
          write_open[entry] <= 1'b0;
        if (req_take && (req_kind == EL_FTQ_WRITE) && (int'(req_tag) == entry))
          write_open[entry] <= 1'b1;
      end
      for (int entry = 0; entry < FLOWS; entry++) begin
        if (rsp_take && (rsp_kind == EL_FTQ_DELETE) && (int'(rsp_tag) == entry))
          delete_open[entry] <= 1'b0;
        if (req_take && (req_kind == EL_FTQ_DELETE) && (int'(req_tag) == entry))
          delete_open[entry] <= 1'b1;
      end
    end
  end

  // A FULL answer names a refusal or an error, ABSENT no slot
  always_comb begin
    if (rsp_valid) begin
      assume (((rsp_kind == EL_FTQ_LOOKUP) && (int'(rsp_tag) < MISSES) &&
               lookup_open[rsp_tag[MISS_W-1:0]]) ||
              ((rsp_kind == EL_FTQ_WRITE) && (int'(rsp_tag) < VICTIMS) &&
               write_open[rsp_tag[VICTIM_W-1:0]]) ||
              ((rsp_kind == EL_FTQ_DELETE) && (int'(rsp_tag) < FLOWS) &&
               delete_open[rsp_tag[FLOW_W-1:0]]));
      if ((rsp_kind == EL_FTQ_LOOKUP) && (rsp_status == EL_LKS_FULL))
        assume (int'(rsp_slot) <= int'(EL_FTQ_FULL_ERROR));
      if ((rsp_kind == EL_FTQ_LOOKUP) && (rsp_status == EL_LKS_ABSENT)) assume (rsp_slot == '0);
      if (rsp_kind != EL_FTQ_LOOKUP) assume ((rsp_status == EL_LKS_HIT) && (rsp_slot == '0));
    end
  end

  // No request names an entry or handle whose last request is unanswered
  assert property (@(posedge clk) disable iff (!rst_n)
      !req_take ||
      ((req_kind == EL_FTQ_LOOKUP) && (int'(req_tag) < MISSES) &&
       !lookup_open[req_tag[MISS_W-1:0]]) ||
      ((req_kind == EL_FTQ_WRITE) && (int'(req_tag) < VICTIMS) &&
       !write_open[req_tag[VICTIM_W-1:0]]) ||
      ((req_kind == EL_FTQ_DELETE) && (int'(req_tag) < FLOWS) &&
       !delete_open[req_tag[FLOW_W-1:0]]));

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // Holders of a fingerprint: live ways (valid, not deleting), miss entries
  // holding fill data and writing victim entries. Waiting, holding and
  // refused miss entries must not name a fingerprint that a live way holds.
  localparam int WAY_COUNT = SETS * WAYS;
  localparam int HOLDERS = WAY_COUNT + MISSES + VICTIMS;

  logic [HOLDERS-1:0] holder_valid;
  logic [   FP_W-1:0] holder_fp     [HOLDERS];
  logic [ MISSES-1:0] miss_open;
  logic [   FP_W-1:0] miss_fp       [MISSES];

  for (genvar set = 0; set < SETS; set++) begin : g_set
    wire [SET_WORD_W-1:0] set_word = u_dut.u_pipe.u_tags.u_tag.g_flop.ram_memory[set];
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      wire [FCT_W-1:0] way_word = set_word[way*FCT_W+:FCT_W];
      assign holder_valid[set*WAYS+way] = way_word[EL_FCT_VALID] && !way_word[EL_FCT_DELETING];
      assign holder_fp[set*WAYS+way] = {way_word[FCT_FP_LSB+:FP_HI_W], SET_W'(set)};
    end
  end

  for (genvar entry = 0; entry < MISSES; entry++) begin : g_miss
    wire [EL_FCM_W-1:0] state = u_dut.u_pipe.u_own.own_state[entry];
    assign holder_valid[WAY_COUNT+entry] = state == EL_FCM_HELD;
    assign holder_fp[WAY_COUNT+entry] = u_dut.u_pipe.u_own.own_fp[entry];
    assign miss_open[entry] = (state == EL_FCM_WAIT) || (state == EL_FCM_HELD) ||
        (state == EL_FCM_NOFLOW);
    assign miss_fp[entry] = u_dut.u_pipe.u_own.own_fp[entry];
  end

  for (genvar entry = 0; entry < VICTIMS; entry++) begin : g_victim
    assign holder_valid[WAY_COUNT+MISSES+entry] =
        u_dut.u_pipe.u_own.vic_state_q[entry] == EL_FCV_WRITING;
    assign holder_fp[WAY_COUNT+MISSES+entry] = u_dut.u_pipe.u_own.vic_fp_q[entry];
  end

  logic owner_twice;
  logic miss_on_way;

  always_comb begin
    owner_twice = 1'b0;
    miss_on_way = 1'b0;
    for (int first = 0; first < HOLDERS; first++) begin
      for (int second = first + 1; second < HOLDERS; second++) begin
        if (holder_valid[first] && holder_valid[second] &&
            (holder_fp[first] == holder_fp[second]))
          owner_twice = 1'b1;
      end
    end
    for (int entry = 0; entry < MISSES; entry++) begin
      for (int way = 0; way < WAY_COUNT; way++) begin
        if (miss_open[entry] && holder_valid[way] && (miss_fp[entry] == holder_fp[way]))
          miss_on_way = 1'b1;
      end
    end
  end

  // Tag words are checked once the invalidation after reset has passed
  wire tags_ready = !u_dut.init_busy;

  assert property (@(posedge clk) disable iff (!rst_n) !tags_ready || !owner_twice);
  assert property (@(posedge clk) disable iff (!rst_n) !tags_ready || !miss_on_way);

  // ==========================================================================
  // Events the bounded depth must reach
  // ==========================================================================
  logic [MISSES-1:0] miss_held;
  logic [VICTIMS-1:0] victim_writing;
  logic [WAY_COUNT-1:0] way_deleting;

  for (genvar entry = 0; entry < MISSES; entry++) begin : g_miss_state
    assign miss_held[entry] = u_dut.u_pipe.u_own.own_state[entry] == EL_FCM_HELD;
  end
  for (genvar entry = 0; entry < VICTIMS; entry++) begin : g_victim_state
    assign victim_writing[entry] = u_dut.u_pipe.u_own.vic_state_q[entry] == EL_FCV_WRITING;
  end
  for (genvar set = 0; set < SETS; set++) begin : g_set_state
    for (genvar way = 0; way < WAYS; way++) begin : g_way_state
      wire [FCT_W-1:0] way_word = g_set[set].set_word[way*FCT_W+:FCT_W];
      assign way_deleting[set*WAYS+way] = way_word[EL_FCT_VALID] && way_word[EL_FCT_DELETING];
    end
  end

  // The reach task asserts that no fill is ever held and expects the
  // assertion to fail within the depth of the ownership check.
  if (REACH) begin : g_reach
    assert property (@(posedge clk) disable iff (!rst_n) !(tags_ready && (|miss_held)));
  end

  // The cover task finds the first cycle of an install, a refusal, a held
  // fill, a deleting way and an eviction
  if (COVER) begin : g_cover
    logic [MISSES-1:0] miss_refused;

    for (genvar entry = 0; entry < MISSES; entry++) begin : g_refused
      assign miss_refused[entry] = u_dut.u_pipe.u_own.own_state[entry] == EL_FCM_NOFLOW;
    end

    cover property (@(posedge clk) disable iff (!rst_n)
        tags_ready && (|holder_valid[WAY_COUNT-1:0]));
    cover property (@(posedge clk) disable iff (!rst_n) tags_ready && (|miss_refused));
    cover property (@(posedge clk) disable iff (!rst_n) tags_ready && (|miss_held));
    cover property (@(posedge clk) disable iff (!rst_n) tags_ready && (|way_deleting));
    cover property (@(posedge clk) disable iff (!rst_n) tags_ready && (|victim_writing));
  end

endmodule
