// ============================================================================
// el_ftbl.v : DRAM flow table with bucket locks
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    // requests from the flow cache
    input  wire                     fc_req_valid,
    output wire                     fc_req_ready,
    input  wire [EL_FTQ_KIND_W-1:0] fc_req_kind,
    input  wire [ EL_FTQ_TAG_W-1:0] fc_req_tag,
    input  wire [     EL_KEY_W-1:0] fc_req_key,
    input  wire [  EL_BUCKET_W-1:0] fc_req_bucket1,
    input  wire [  EL_BUCKET_W-1:0] fc_req_bucket2,
    input  wire [      EL_FP_W-1:0] fc_req_fp,
    input  wire                     fc_req_create,
    input  wire [    EL_SLOT_W-1:0] fc_req_slot,
    input  wire [     EL_CTX_W-1:0] fc_req_ctx,

    // responses to the flow cache
    output wire                     fc_rsp_valid,
    input  wire                     fc_rsp_ready,
    output wire [EL_FTQ_KIND_W-1:0] fc_rsp_kind,
    output wire [ EL_FTQ_TAG_W-1:0] fc_rsp_tag,
    output wire [     EL_LKS_W-1:0] fc_rsp_status,
    output wire [    EL_SLOT_W-1:0] fc_rsp_slot,
    output wire [     EL_CTX_W-1:0] fc_rsp_ctx,

    // on-chip probe
    output wire                 fc_probe_valid,
    input  wire                 fc_probe_ready,
    output wire [  EL_FP_W-1:0] fc_probe_fp,
    output wire [EL_SLOT_W-1:0] fc_probe_slot,
    input  wire                 fc_probe_rvalid,
    input  wire                 fc_probe_hit,

    // aged flows with held segments
    output wire                   fc_age_valid,
    input  wire                   fc_age_ready,
    output wire [   EL_KEY_W-1:0] fc_age_key,
    output wire [EL_BUCKET_W-1:0] fc_age_bucket1,
    output wire [EL_BUCKET_W-1:0] fc_age_bucket2,
    output wire [    EL_FP_W-1:0] fc_age_fp,
    output wire                   fc_age_hold,
    output wire                   fc_age_dir,
    output wire [   EL_AUX_W-1:0] fc_age_aux,

    // hold loads of evicted flows
    input  wire                 fc_hold_valid,
    output wire                 fc_hold_ready,
    input  wire [EL_SLOT_W-1:0] fc_hold_slot,
    input  wire                 fc_hold_dir,
    input  wire [ EL_AUX_W-1:0] fc_hold_aux,

    // DRAM client port
    output wire                     axi_awvalid,
    input  wire                     axi_awready,
    output wire [ EL_AXI_FT_TAG_W-1:0] axi_awtag,
    output wire [EL_AXI_ADDR_W-1:0] axi_awaddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_awlen,
    output wire                     axi_wvalid,
    input  wire                     axi_wready,
    output wire [EL_AXI_DATA_W-1:0] axi_wdata,
    output wire [EL_AXI_STRB_W-1:0] axi_wstrb,
    output wire                     axi_wlast,
    input  wire                     axi_bvalid,
    output wire                     axi_bready,
    input  wire [ EL_AXI_FT_TAG_W-1:0] axi_btag,
    input  wire [              1:0] axi_bresp,
    output wire                     axi_arvalid,
    input  wire                     axi_arready,
    output wire [ EL_AXI_FT_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,
    input  wire                     axi_rvalid,
    output wire                     axi_rready,
    input  wire [ EL_AXI_FT_TAG_W-1:0] axi_rtag,
    input  wire [EL_AXI_DATA_W-1:0] axi_rdata,
    input  wire [              1:0] axi_rresp,
    input  wire                     axi_rlast,

    // events
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,

    // configuration and status
    input  wire [EL_AXI_ADDR_W-1:0] cfg_sig_base,
    input  wire [EL_AXI_ADDR_W-1:0] cfg_slot_base,
    input  wire [              1:0] cfg_untracked,
    input  wire [    EL_TIME_W-1:0] cfg_idle_timeout,
    input  wire [             15:0] cfg_sweep_rate,
    input  wire                     quiesce,
    input  wire                     tick,
    input  wire [    EL_TIME_W-1:0] now,
    input  wire                     init_start,
    output wire                     init_done,
    output wire                     gen_dec_valid,
    output wire [     EL_GEN_W-1:0] gen_dec_gen,
    output wire [              4:0] cnt_inc,
    output wire                     idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer OPS = EL_FT_OPS;
  localparam integer OP_W = EL_FT_OP_W;
  localparam integer BW = EL_BUCKET_W;

  // Ages come from the time value and bursts are counted by beats.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                unused_inputs = tick ^ axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Request queue
  // ==========================================================================
  wire                table_ready;
  wire                head_valid;
  wire                head_ready;
  wire [EL_FTQ_W-1:0] head_data;
  wire [         1:0] head_count;
  wire                queue_ready;

  // nothing is accepted before the table has been cleared
  assign fc_req_ready = queue_ready && table_ready;

  el_fifo #(
      .WIDTH(EL_FTQ_W),
      .DEPTH(2)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fc_req_valid && table_ready),
      .in_ready(queue_ready),
      .in_data({
        fc_req_ctx,
        fc_req_slot,
        fc_req_create,
        fc_req_fp,
        fc_req_bucket2,
        fc_req_bucket1,
        fc_req_key,
        fc_req_tag,
        fc_req_kind
      }),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data(head_data),
      .count(head_count)
  );

  wire [    EL_FTQ_KIND_W-1:0] head_kind = head_data[0+:EL_FTQ_KIND_W];
  wire [     EL_FTQ_TAG_W-1:0] head_tag = head_data[EL_FTQ_KIND_W+:EL_FTQ_TAG_W];
  wire [         EL_KEY_W-1:0] head_key = head_data[EL_FTQ_KEY_LSB+:EL_KEY_W];
  wire [               BW-1:0] head_bucket1 = head_data[EL_FTQ_B1_LSB+:BW];
  wire [               BW-1:0] head_bucket2 = head_data[EL_FTQ_B2_LSB+:BW];
  wire [          EL_FP_W-1:0] head_fp = head_data[EL_FTQ_FP_LSB+:EL_FP_W];
  wire                         head_create = head_data[EL_FTQ_CREATE_LSB];
  wire [        EL_SLOT_W-1:0] head_slot = head_data[EL_FTQ_SLOT_LSB+:EL_SLOT_W];
  wire [         EL_CTX_W-1:0] head_ctx = head_data[EL_FTQ_CTX_LSB+:EL_CTX_W];
  wire                         head_lookup = head_kind == EL_FTQ_LOOKUP;
  wire [               BW-1:0] head_lock1 = head_lookup ? head_bucket1 : head_slot[EL_SLOT_W-1:2];

  // ==========================================================================
  // Operation table wires
  // ==========================================================================
  wire [              OPS-1:0] op_active;
  wire [           OPS*BW-1:0] lock_bucket1;
  wire [           OPS*BW-1:0] lock_bucket2;
  wire [OPS*EL_FT_PHASE_W-1:0] op_phase_flat;
  wire [              OPS-1:0] kick_waiting;
  wire                         kick_blocked;
  wire [            OPS*2-1:0] op_kind_flat;
  wire [    OPS*EL_SLOT_W-1:0] op_slot_flat;
  wire [      OPS*EL_FP_W-1:0] op_fp_flat;
  wire [            OPS*8-1:0] op_age_flat;
  wire [              OPS-1:0] op_gen_flat;
  wire [              OPS-1:0] op_held_flat;
  wire [              OPS-1:0] op_drop_flat;
  wire [             OP_W-1:0] alloc_op;
  wire                         alloc_any;
  wire [             OP_W-1:0] kick_wait_op;
  wire                         kick_start;
  wire                         kick_writes_done;
  wire                         kick_error;
  wire [              OPS-1:0] build_request;
  wire [                  1:0] build_kind;
  wire [         EL_LKS_W-1:0] build_status;
  wire                         build_error;
  wire                         build_read_error;
  wire [     EL_FTQ_TAG_W-1:0] build_tag;
  wire [        EL_SLOT_W-1:0] build_slot;
  wire [          EL_FP_W-1:0] build_fp;
  wire                         build_gen;
  wire                         build_lost;
  wire                         build_held;
  wire                         sweep_probe_request;
  wire [          EL_FP_W-1:0] sweep_probe_fp;
  wire [        EL_SLOT_W-1:0] sweep_probe_slot;

  function automatic [BW-1:0] first_bucket(input [OP_W-1:0] op);
    first_bucket = lock_bucket1[op*BW+:BW];
  endfunction

  function automatic [BW-1:0] second_bucket(input [OP_W-1:0] op);
    second_bucket = lock_bucket2[op*BW+:BW];
  endfunction

  wire           head_busy;
  wire [OPS-1:0] head_hit_ops;
  wire           head_hit_tree;
  wire           sweep_lock_busy;

  // lock waits
  wire           wait_room;
  wire [OPS-1:0] op_waiting;
  wire [OPS-1:0] engine_ops;
  wire           head_wait;

  // A head whose buckets are held waits in an operation of its own, unless
  // the kick-out engine holds them, which must see the head to give way.
  assign head_wait  = head_busy && wait_room && !head_hit_tree && !(|(head_hit_ops & engine_ops));

  assign head_ready = head_valid && table_ready && alloc_any && (!head_busy || head_wait);

  // ==========================================================================
  // Sweep, epochs and probe port
  // ==========================================================================
  wire [          4:0] age_shift;
  wire [          7:0] age_now;
  wire [          7:0] age_limit;
  wire                 sweep_alloc;
  wire [       BW-1:0] sweep_bucket;
  wire [          2:0] sweep_from;
  wire                 sweep_active;
  wire [     OP_W-1:0] sweep_op;
  wire                 sweep_probe_answer;
  wire                 sweep_probe_hit;
  wire                 sweep_hold;
  wire                 hold_idle;
  wire                 age_start;
  wire                 age_block;
  wire                 build_hold;
  wire                 r_hold;
  wire                 probe_idle;
  wire                 kick_probe_request;
  wire [  EL_FP_W-1:0] kick_probe_fp;
  wire [EL_SLOT_W-1:0] kick_probe_slot;
  wire                 kick_probe_taken;
  wire                 kick_probe_answer;
  wire [     OP_W-1:0] build_op_q;
  wire                 build_done;
  wire                 build_sweep = build_kind == EL_FT_KIND_SWEEP;
  wire                 load_unlock_valid;
  wire [     OP_W-1:0] load_unlock_op;

  el_ftbl_sweep #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_sweep (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_idle_timeout   (cfg_idle_timeout),
      .cfg_sweep_rate     (cfg_sweep_rate),
      .now                (now),
      .table_ready        (table_ready),
      .quiesce            (quiesce),
      .age_shift          (age_shift),
      .age_now            (age_now),
      .age_limit          (age_limit),
      .alloc_any          (alloc_any),
      .head_ready         (head_ready),
      .alloc_op           (alloc_op),
      .lock_busy          (sweep_lock_busy),
      .sweep_alloc        (sweep_alloc),
      .sweep_bucket       (sweep_bucket),
      .sweep_from         (sweep_from),
      .sweep_active       (sweep_active),
      .sweep_op           (sweep_op),
      .done_valid         (build_done && build_sweep),
      .done_hold          (build_hold),
      .done_op            (build_op_q),
      .done_status        (build_status),
      .done_error         (build_error),
      .done_entry         (build_slot[1:0]),
      .fc_hold_valid      (fc_hold_valid),
      .fc_hold_ready      (fc_hold_ready),
      .fc_hold_slot       (fc_hold_slot),
      .fc_hold_dir        (fc_hold_dir),
      .fc_hold_aux        (fc_hold_aux),
      .sweep_hold         (sweep_hold),
      .hold_idle          (hold_idle),
      .age_start          (age_start),
      .fc_age_valid       (fc_age_valid),
      .fc_age_hold        (fc_age_hold),
      .fc_age_dir         (fc_age_dir),
      .fc_age_aux         (fc_age_aux),
      .sweep_probe_request(sweep_probe_request),
      .sweep_probe_fp     (sweep_probe_fp),
      .sweep_probe_slot   (sweep_probe_slot),
      .sweep_probe_answer (sweep_probe_answer),
      .sweep_probe_hit    (sweep_probe_hit),
      .kick_probe_request (kick_probe_request),
      .kick_probe_fp      (kick_probe_fp),
      .kick_probe_slot    (kick_probe_slot),
      .kick_probe_taken   (kick_probe_taken),
      .kick_probe_answer  (kick_probe_answer),
      .probe_idle         (probe_idle),
      .fc_probe_valid     (fc_probe_valid),
      .fc_probe_ready     (fc_probe_ready),
      .fc_probe_fp        (fc_probe_fp),
      .fc_probe_slot      (fc_probe_slot),
      .fc_probe_rvalid    (fc_probe_rvalid),
      .fc_probe_hit       (fc_probe_hit)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [   EL_TIME_W-1:0] head_seen_full = head_ctx[EL_CTX_SEEN_LSB+:EL_TIME_W] >> age_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    alloc_valid = head_ready || sweep_alloc;
  wire [          BW-1:0] alloc_bucket1 = head_ready ? head_lock1 : sweep_bucket;
  wire                    alloc_pair = head_ready && head_lookup;

  // ==========================================================================
  // Kick-out engine wires
  // ==========================================================================
  wire                    kick_busy;
  wire                    kick_searching;
  wire [        OP_W-1:0] kick_op;
  wire                    kick_finish;
  wire                    kick_found;
  wire                    kick_aborted;
  wire                    kick_collided;
  wire [   EL_SLOT_W-1:0] kick_slot;
  wire                    kick_move;
  wire [   EL_SLOT_W-1:0] kick_move_slot;
  wire                    kick_ar_request;
  wire                    kick_ar_block;
  wire [            31:0] kick_ar_offset;
  wire [EL_AXI_LEN_W-1:0] kick_ar_len;
  wire                    kick_ar_taken;
  wire                    kick_aw_request;
  wire                    kick_aw_block;
  wire [            31:0] kick_aw_offset;
  wire [EL_AXI_LEN_W-1:0] kick_aw_len;
  wire [  EL_FT_WD_W-1:0] kick_aw_desc;
  wire [          BW-1:0] kick_aw_bucket;
  wire                    kick_aw_taken;
  wire                    kick_beat_block;
  wire                    kick_beat_root;
  wire [EL_FT_NODE_W-1:0] kick_beat_block_index;
  wire [             1:0] kick_beat_slot_index;
  wire                    kick_lock_set;
  wire [EL_FT_NODE_W-1:0] kick_lock_set_index;
  wire [          BW-1:0] kick_lock_set_bucket;
  wire                    kick_lock_clear;
  wire [EL_FT_NODE_W-1:0] kick_lock_clear_index;
  wire                    kick_lock_clear_all;
  wire [          BW-1:0] kick_lock_query;
  wire                    kick_lock_busy;
  wire [   EL_SLOT_W-1:0] kick_lost_slot;
  wire                    kick_lost_hit;

  // ==========================================================================
  // Inserts waiting for the kick-out engine
  // ==========================================================================
  genvar waiting;
  generate
    for (waiting = 0; waiting < OPS; waiting = waiting + 1) begin : g_waiting
      assign kick_waiting[waiting] =
          op_phase_flat[waiting*EL_FT_PHASE_W+:EL_FT_PHASE_W] == EL_FT_KICK_WAIT;
      assign op_active[waiting] =
          op_phase_flat[waiting*EL_FT_PHASE_W+:EL_FT_PHASE_W] != EL_FT_FREE;
    end
  endgenerate

  // ==========================================================================
  // Lock table
  // ==========================================================================
  wire           claim_busy;
  wire           claim_valid;
  wire [OPS-1:0] claim_mask = {{(OPS - 1) {1'b0}}, claim_valid} << kick_wait_op;

  assign engine_ops = claim_mask | ({{(OPS - 1) {1'b0}}, kick_busy} << kick_op);

  el_ftbl_lock u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .set_valid        (alloc_valid),
      .set_op           (alloc_op),
      .set_bucket1      (alloc_bucket1),
      .set_bucket2      (head_bucket2),
      .set_pair         (alloc_pair),
      .clear_valid      (build_done),
      .clear_op         (build_op_q),
      .unlock_valid     (load_unlock_valid),
      .unlock_op        (load_unlock_op),
      .query_bucket1    (head_lock1),
      .query_bucket2    (head_bucket2),
      .query_pair       (head_lookup),
      .query_skip       (kick_waiting),
      .query_busy       (head_busy),
      .query_hit_ops    (head_hit_ops),
      .query_hit_tree   (head_hit_tree),
      .wait_valid       (head_ready && head_busy),
      .wait_room        (wait_room),
      .op_waiting       (op_waiting),
      .claim_bucket1    (first_bucket(kick_wait_op)),
      .claim_bucket2    (second_bucket(kick_wait_op)),
      .claim_skip       (kick_waiting | claim_mask),
      .claim_busy       (claim_busy),
      .sweep_bucket     (sweep_bucket),
      .sweep_busy       (sweep_lock_busy),
      .kick_set_valid   (kick_lock_set),
      .kick_set_index   (kick_lock_set_index),
      .kick_set_bucket  (kick_lock_set_bucket),
      .kick_clear_valid (kick_lock_clear),
      .kick_clear_index (kick_lock_clear_index),
      .kick_clear_all   (kick_lock_clear_all),
      .kick_query_bucket(kick_lock_query),
      .kick_query_skip  (kick_waiting),
      .kick_query_busy  (kick_lock_busy),
      .lock_bucket1     (lock_bucket1),
      .lock_bucket2     (lock_bucket2)
  );

  // ==========================================================================
  // Address issue and table clear
  // ==========================================================================
  wire [       OPS-1:0] ar_take;
  wire [       OPS-1:0] aw_take;
  wire                  desc_valid;
  wire                  desc_ready;
  wire                  desc_room;
  wire [EL_FT_WD_W-1:0] desc;
  wire                  wdata_idle;
  wire                  clear_active;
  wire                  change_valid;
  wire [        BW-1:0] change_bucket;

  el_ftbl_issue #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_phase       (op_phase_flat),
      .op_kind        (op_kind_flat),
      .op_slot        (op_slot_flat),
      .op_fp          (op_fp_flat),
      .op_age         (op_age_flat),
      .op_gen         (op_gen_flat),
      .op_held        (op_held_flat),
      .op_drop        (op_drop_flat),
      .op_waiting     (op_waiting),
      .lock_bucket1   (lock_bucket1),
      .lock_bucket2   (lock_bucket2),
      .ar_take        (ar_take),
      .aw_take        (aw_take),
      .kick_op        (kick_op),
      .kick_ar_request(kick_ar_request),
      .kick_ar_block  (kick_ar_block),
      .kick_ar_offset (kick_ar_offset),
      .kick_ar_len    (kick_ar_len),
      .kick_ar_taken  (kick_ar_taken),
      .kick_aw_request(kick_aw_request),
      .kick_aw_block  (kick_aw_block),
      .kick_aw_offset (kick_aw_offset),
      .kick_aw_len    (kick_aw_len),
      .kick_aw_desc   (kick_aw_desc),
      .kick_aw_bucket (kick_aw_bucket),
      .kick_aw_taken  (kick_aw_taken),
      .change_valid   (change_valid),
      .change_bucket  (change_bucket),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_room      (desc_room),
      .desc           (desc),
      .wdata_idle     (wdata_idle),
      .init_start     (init_start),
      .init_done      (init_done),
      .clear_active   (clear_active),
      .table_ready    (table_ready),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awtag      (axi_awtag),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_bvalid     (axi_bvalid),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_artag      (axi_artag),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .cfg_sig_base   (cfg_sig_base),
      .cfg_slot_base  (cfg_slot_base)
  );

  // ==========================================================================
  // Write data
  // ==========================================================================
  reg                      r_valid_q;
  reg                      r_error_q;
  reg  [         OP_W-1:0] r_op_q;
  reg  [EL_AXI_DATA_W-1:0] r_data_q;
  wire                     r_kick_beat;
  wire                     r_sig_we;
  wire [           OP_W:0] r_sig_addr;

  el_ftbl_wdata u_wdata (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_room      (desc_room),
      .desc           (desc),
      .key_we         (head_ready && head_lookup),
      .key_addr       (alloc_op),
      .key_data       (head_key),
      .ctx_we         (head_ready && head_kind == EL_FTQ_WRITE),
      .ctx_addr       (alloc_op),
      .ctx_data       (head_ctx),
      .sig_we         (r_sig_we),
      .sig_addr       (r_sig_addr),
      .sig_data       (r_data_q),
      .kick_block_we  (r_valid_q && r_kick_beat && kick_beat_block),
      .kick_block_addr(kick_beat_block_index),
      .kick_slot_we   (r_valid_q && r_kick_beat && !kick_beat_block),
      .kick_slot_index(kick_beat_slot_index),
      .kick_data      (r_data_q),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .idle           (wdata_idle)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [EL_KEY_W-1:0] r_key;

  el_ram_1r1w #(
      .WIDTH(EL_KEY_W),
      .DEPTH(OPS)
  ) u_key_compare (
      .clk  (clk),
      .re   (axi_rvalid),
      .raddr(axi_rtag),
      .rdata(r_key),
      .we   (head_ready && head_lookup),
      .waddr(alloc_op),
      .wdata(head_key)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_error_q <= 1'b0;
      r_op_q    <= {OP_W{1'b0}};
    end else begin
      r_valid_q <= axi_rvalid;
      r_error_q <= axi_rvalid && axi_rresp != 2'b00;
      r_op_q    <= axi_rtag;
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid) begin
      r_data_q <= axi_rdata;
    end
  end

  assign axi_rready = 1'b1;
  assign axi_bready = 1'b1;

  wire [EL_FT_PHASE_W-1:0] r_phase;
  wire [              2:0] r_beat;
  wire [      EL_FP_W-1:0] r_fp;
  wire [              2:0] r_free;
  wire                     r_sig_beat = r_phase == EL_FT_SIG_SECOND || r_phase == EL_FT_SIG_WAIT;
  wire                     r_slot_beat = r_phase == EL_FT_SLOT_WAIT;
  wire                     r_key_beat = r_phase == EL_FT_KEY_WAIT;
  assign r_kick_beat = r_phase == EL_FT_KICK;

  // The root blocks read again when the search of a waiting insert starts
  // also replace the insert's own copies, because other searches may have
  // moved flows into its buckets while it waited, and the insert writes its
  // entry into the block from that copy.
  wire r_root_beat = r_kick_beat && kick_beat_root;

  assign r_sig_we   = r_valid_q && (r_sig_beat || r_phase == EL_FT_BLOCK_WAIT || r_root_beat);
  assign r_sig_addr = {r_op_q, r_root_beat ? kick_beat_block_index[0] : (r_sig_beat && r_beat[0])};

  wire        r_hit;
  wire [ 1:0] r_hit_entry;
  wire        r_hit_written;
  wire        r_hit_held;
  wire        r_hit_gen;
  wire        r_space;
  wire [ 1:0] r_space_entry;
  wire        r_expired;
  wire [ 1:0] r_expired_entry;
  wire [63:0] r_expired_word;

  el_ftbl_match u_match (
      .block        (r_data_q),
      .fp           (r_fp),
      .age_now      (age_now),
      .age_limit    (age_limit),
      .expired_from (r_free),
      .hold_only    (r_hold),
      .hold_entry   (r_free[1:0]),
      .hit          (r_hit),
      .hit_entry    (r_hit_entry),
      .hit_written  (r_hit_written),
      .hit_held     (r_hit_held),
      .hit_gen      (r_hit_gen),
      .space        (r_space),
      .space_entry  (r_space_entry),
      .expired      (r_expired),
      .expired_entry(r_expired_entry),
      .expired_word (r_expired_word)
  );

  wire r_key_low_equal = r_data_q == r_key[0+:EL_AXI_DATA_W];
  wire r_key_high_equal = r_data_q[0+:EL_FT_KEY_HIGH_W] == r_key[EL_AXI_DATA_W+:EL_FT_KEY_HIGH_W];

  wire r_low_we = r_valid_q && ((r_slot_beat && r_beat == 3'd2) || (r_key_beat && r_beat == 3'd0));
  wire r_high_we = r_valid_q && ((r_slot_beat && r_beat == 3'd3) || (r_key_beat && r_beat == 3'd1));

  // ==========================================================================
  // Kick-out engine
  // ==========================================================================
  // A request at the head that needs a bucket of a search that has not begun
  // its moves makes the search give way, so no request waits behind a search
  // of a full table.
  wire head_waiting = head_valid && table_ready;
  wire kick_abort = head_waiting && kick_searching && (head_hit_tree || head_hit_ops[kick_op]);
  wire kick_write_failed = axi_bvalid && !clear_active && axi_bresp != 2'b00 && axi_btag == kick_op;

  el_ftbl_kick #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_kick (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (kick_start),
      .start_op         (kick_wait_op),
      .start_bucket1    (first_bucket(kick_wait_op)),
      .start_bucket2    (second_bucket(kick_wait_op)),
      .busy             (kick_busy),
      .searching        (kick_searching),
      .kick_op          (kick_op),
      .abort            (kick_abort),
      .finish_valid     (kick_finish),
      .finish_found     (kick_found),
      .finish_blocked   (kick_blocked),
      .finish_aborted   (kick_aborted),
      .finish_collided  (kick_collided),
      .finish_slot      (kick_slot),
      .move_done        (kick_move),
      .move_slot        (kick_move_slot),
      .ar_request       (kick_ar_request),
      .ar_block         (kick_ar_block),
      .ar_offset        (kick_ar_offset),
      .ar_len           (kick_ar_len),
      .ar_taken         (kick_ar_taken),
      .aw_request       (kick_aw_request),
      .aw_block         (kick_aw_block),
      .aw_offset        (kick_aw_offset),
      .aw_len           (kick_aw_len),
      .aw_desc          (kick_aw_desc),
      .aw_bucket        (kick_aw_bucket),
      .aw_taken         (kick_aw_taken),
      .writes_done      (kick_writes_done),
      .writes_error     (kick_error),
      .write_failed     (kick_write_failed),
      .beat_valid       (r_valid_q && r_kick_beat),
      .beat_error       (r_error_q),
      .beat_hit         (r_hit),
      .beat_data        (r_data_q),
      .beat_block       (kick_beat_block),
      .beat_root        (kick_beat_root),
      .beat_block_index (kick_beat_block_index),
      .beat_slot_index  (kick_beat_slot_index),
      .lock_set_valid   (kick_lock_set),
      .lock_set_index   (kick_lock_set_index),
      .lock_set_bucket  (kick_lock_set_bucket),
      .lock_clear_valid (kick_lock_clear),
      .lock_clear_index (kick_lock_clear_index),
      .lock_clear_all   (kick_lock_clear_all),
      .lock_query_bucket(kick_lock_query),
      .lock_query_busy  (kick_lock_busy),
      .lost_query_slot  (kick_lost_slot),
      .lost_query_hit   (kick_lost_hit),
      .probe_request    (kick_probe_request),
      .probe_taken      (kick_probe_taken),
      .probe_fp         (kick_probe_fp),
      .probe_slot       (kick_probe_slot),
      .probe_answer     (kick_probe_answer),
      .probe_hit        (fc_probe_hit)
  );

  // ==========================================================================
  // Lost-slot table
  // ==========================================================================
  wire [EL_SLOT_W-1:0] lost_query_slot;
  wire                 lost_query_hit;
  wire                 lost_query_gen;
  wire                 lost_query_held;
  wire                 lost_room;
  wire                 lost_update_valid;
  wire                 lost_update_record;
  wire [EL_SLOT_W-1:0] lost_update_slot;
  wire                 lost_update_gen;
  wire                 lost_update_held;

  el_ftbl_lost u_lost (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (init_start),
      .update_valid (lost_update_valid),
      .update_record(lost_update_record),
      .update_slot  (lost_update_slot),
      .update_gen   (lost_update_gen),
      .update_held  (lost_update_held),
      .room         (lost_room),
      .drop_valid   (kick_move),
      .drop_slot    (kick_move_slot),
      .query_slot   (lost_query_slot),
      .query_hit    (lost_query_hit),
      .query_gen    (lost_query_gen),
      .query_held   (lost_query_held),
      .victim_slot  (kick_lost_slot),
      .victim_hit   (kick_lost_hit)
  );

  // ==========================================================================
  // Remembered refusals
  // ==========================================================================
  wire [OP_W-1:0] check_wait_op;
  wire            check_any;
  wire            check_take;
  wire            check_result_valid;
  wire [OP_W-1:0] check_result_op;
  wire            check_result_refused;

  el_ftbl_refuse u_refuse (
      .clk(clk),
      .rst_n(rst_n),
      .check_valid(check_any),
      .check_op(check_wait_op),
      .check_bucket1(first_bucket(check_wait_op)),
      .check_bucket2(second_bucket(check_wait_op)),
      .check_take(check_take),
      .result_valid(check_result_valid),
      .result_op(check_result_op),
      .result_refused(check_result_refused),
      .record_valid  (kick_finish && !kick_found && !kick_blocked && !kick_error && !kick_aborted
                      && !kick_collided),
      .record_bucket1(first_bucket(kick_op)),
      .record_bucket2(second_bucket(kick_op)),
      .change_valid(change_valid),
      .change_bucket(change_bucket),
      .clear(init_start)
  );

  // ==========================================================================
  // Answers
  // ==========================================================================
  wire respond_idle;

  el_ftbl_respond #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_respond (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (build_request),
      .answer_op     (build_op_q),
      .answer_done   (build_done),
      .op_kind       (build_kind),
      .op_status     (build_status),
      .op_error      (build_error),
      .op_read_error (build_read_error),
      .op_tag        (build_tag),
      .op_slot       (build_slot),
      .op_fp         (build_fp),
      .op_gen        (build_gen),
      .op_lost       (build_lost),
      .op_held       (build_held),
      .op_bucket     (first_bucket(build_op_q)),
      .read_low_we   (r_low_we),
      .read_high_we  (r_high_we),
      .read_addr     (r_op_q),
      .read_data     (r_data_q),
      .fc_rsp_valid  (fc_rsp_valid),
      .fc_rsp_ready  (fc_rsp_ready),
      .fc_rsp_kind   (fc_rsp_kind),
      .fc_rsp_tag    (fc_rsp_tag),
      .fc_rsp_status (fc_rsp_status),
      .fc_rsp_slot   (fc_rsp_slot),
      .fc_rsp_ctx    (fc_rsp_ctx),
      .fc_age_valid  (fc_age_valid),
      .fc_age_ready  (fc_age_ready),
      .fc_age_key    (fc_age_key),
      .fc_age_bucket1(fc_age_bucket1),
      .fc_age_bucket2(fc_age_bucket2),
      .fc_age_fp     (fc_age_fp),
      .evq_valid     (evq_valid),
      .evq_ready     (evq_ready),
      .evq_event     (evq_event),
      .kick_move     (kick_move),
      .age_start     (age_start),
      .age_block     (age_block),
      .cnt_inc       (cnt_inc),
      .gen_dec_valid (gen_dec_valid),
      .gen_dec_gen   (gen_dec_gen),
      .idle          (respond_idle)
  );

  // ==========================================================================
  // Operation table
  // ==========================================================================
  wire head_held = |head_ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4]
                   || |head_ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];

  el_ftbl_ops u_ops (
      .clk                 (clk),
      .rst_n               (rst_n),
      .head_ready          (head_ready),
      .head_kind           (head_kind),
      .head_tag            (head_tag),
      .head_fp             (head_fp),
      .head_slot           (head_slot),
      .head_create         (head_create),
      .head_age            (head_lookup ? age_now : head_seen_full[7:0]),
      .head_gen            (!head_lookup && head_ctx[EL_CTX_GEN_LSB]),
      .head_held           (!head_lookup && head_held),
      .sweep_alloc         (sweep_alloc),
      .sweep_hold          (sweep_hold),
      .sweep_from          (sweep_from),
      .sweep_op            (sweep_op),
      .alloc_op            (alloc_op),
      .alloc_any           (alloc_any),
      .lock_bucket1        (lock_bucket1),
      .lock_bucket2        (lock_bucket2),
      .ar_take             (ar_take),
      .aw_take             (aw_take),
      .axi_bvalid          (axi_bvalid),
      .axi_btag            (axi_btag),
      .axi_bresp           (axi_bresp),
      .clear_active        (clear_active),
      .r_valid_q           (r_valid_q),
      .r_error_q           (r_error_q),
      .r_op_q              (r_op_q),
      .r_phase             (r_phase),
      .r_beat              (r_beat),
      .r_fp                (r_fp),
      .r_free              (r_free),
      .r_hold              (r_hold),
      .r_hit               (r_hit),
      .r_hit_entry         (r_hit_entry),
      .r_hit_written       (r_hit_written),
      .r_hit_held          (r_hit_held),
      .r_hit_gen           (r_hit_gen),
      .r_space             (r_space),
      .r_space_entry       (r_space_entry),
      .r_expired           (r_expired),
      .r_expired_entry     (r_expired_entry),
      .r_expired_word      (r_expired_word),
      .r_key_low_equal     (r_key_low_equal),
      .r_key_high_equal    (r_key_high_equal),
      .cfg_untracked       (cfg_untracked),
      .sweep_probe_answer  (sweep_probe_answer),
      .probe_hit           (sweep_probe_hit),
      .sweep_probe_request (sweep_probe_request),
      .sweep_probe_fp      (sweep_probe_fp),
      .sweep_probe_slot    (sweep_probe_slot),
      .sweep_active        (sweep_active),
      .kick_busy           (kick_busy),
      .kick_op             (kick_op),
      .kick_aw_taken       (kick_aw_taken),
      .kick_finish         (kick_finish),
      .kick_found          (kick_found),
      .kick_blocked        (kick_blocked),
      .kick_aborted        (kick_aborted),
      .kick_collided       (kick_collided),
      .kick_slot           (kick_slot),
      .kick_wait_op        (kick_wait_op),
      .kick_start          (kick_start),
      .claim_valid         (claim_valid),
      .claim_blocked       (claim_busy),
      .kick_writes_done    (kick_writes_done),
      .kick_error          (kick_error),
      .check_wait_op       (check_wait_op),
      .check_any           (check_any),
      .check_take          (check_take),
      .check_result_valid  (check_result_valid),
      .check_result_op     (check_result_op),
      .check_result_refused(check_result_refused),
      .build_done          (build_done),
      .build_op            (build_op_q),
      .age_block           (age_block),
      .build_request       (build_request),
      .build_kind          (build_kind),
      .build_status        (build_status),
      .build_error         (build_error),
      .build_read_error    (build_read_error),
      .build_tag           (build_tag),
      .build_slot          (build_slot),
      .build_fp            (build_fp),
      .build_gen           (build_gen),
      .build_lost          (build_lost),
      .build_held          (build_held),
      .build_hold          (build_hold),
      .unlock_valid        (load_unlock_valid),
      .unlock_op           (load_unlock_op),
      .op_phase_flat       (op_phase_flat),
      .op_kind_flat        (op_kind_flat),
      .op_slot_flat        (op_slot_flat),
      .op_fp_flat          (op_fp_flat),
      .op_age_flat         (op_age_flat),
      .op_gen_flat         (op_gen_flat),
      .op_held_flat        (op_held_flat),
      .op_drop_flat        (op_drop_flat),
      .lost_query_slot     (lost_query_slot),
      .lost_query_hit      (lost_query_hit),
      .lost_query_gen      (lost_query_gen),
      .lost_query_held     (lost_query_held),
      .lost_room           (lost_room),
      .lost_update_valid   (lost_update_valid),
      .lost_update_record  (lost_update_record),
      .lost_update_slot    (lost_update_slot),
      .lost_update_gen     (lost_update_gen),
      .lost_update_held    (lost_update_held)
  );

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = !clear_active && !(|op_active) && head_count == 2'd0 && wdata_idle
                && !axi_arvalid && !axi_awvalid && respond_idle && probe_idle && !r_valid_q
                && !kick_busy && hold_idle;

endmodule
