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

    // DRAM client port
    output wire                     axi_awvalid,
    input  wire                     axi_awready,
    output wire [ EL_AXI_TAG_W-1:0] axi_awtag,
    output wire [EL_AXI_ADDR_W-1:0] axi_awaddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_awlen,
    output wire                     axi_wvalid,
    input  wire                     axi_wready,
    output wire [EL_AXI_DATA_W-1:0] axi_wdata,
    output wire                     axi_wlast,
    input  wire                     axi_bvalid,
    output wire                     axi_bready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_btag,
    input  wire [              1:0] axi_bresp,
    output wire                     axi_arvalid,
    input  wire                     axi_arready,
    output wire [ EL_AXI_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,
    input  wire                     axi_rvalid,
    output wire                     axi_rready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_rtag,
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
  localparam [BW-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  localparam [BW-1:0] BUCKET_ONE = 1;
  localparam integer CLEAR_BURSTS = (1 << (FLOWS_LOG2 - 1)) / EL_FT_CLEAR_BEATS;
  localparam integer CLEAR_W = FLOWS_LOG2;
  localparam integer KEY_HIGH_W = EL_KEY_W - EL_AXI_DATA_W;

  // sweep outcomes
  localparam [1:0] SWEEP_NONE = 2'd0;
  localparam [1:0] SWEEP_AGED = 2'd1;
  localparam [1:0] SWEEP_LOAD = 2'd2;

  localparam [31:0] CLEAR_COUNT = CLEAR_BURSTS;
  localparam [31:0] CLEAR_BEATS_LESS = EL_FT_CLEAR_BEATS - 1;
  localparam [FLOWS_LOG2-1:0] CLEAR_LAST = CLEAR_COUNT[FLOWS_LOG2-1:0];
  localparam [EL_AXI_LEN_W-1:0] CLEAR_LEN = CLEAR_BEATS_LESS[EL_AXI_LEN_W-1:0];

  // Ages come from the time value and bursts are counted by beats, so the
  // tick, the last flag and the response codes are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                unused_inputs = tick ^ (|axi_bresp) ^ (|axi_rresp) ^ axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Request queue
  // ==========================================================================
  reg                 table_ready_q;
  wire                head_valid;
  wire                head_ready;
  wire [EL_FTQ_W-1:0] head_data;
  wire [         1:0] head_count;
  wire                queue_ready;

  // nothing is accepted before the table has been cleared
  assign fc_req_ready = queue_ready && table_ready_q;

  el_fifo #(
      .WIDTH(EL_FTQ_W),
      .DEPTH(2)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fc_req_valid && table_ready_q),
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

  wire [EL_FTQ_KIND_W-1:0] head_kind = head_data[0+:EL_FTQ_KIND_W];
  wire [ EL_FTQ_TAG_W-1:0] head_tag = head_data[EL_FTQ_KIND_W+:EL_FTQ_TAG_W];
  localparam integer HEAD_KEY_LSB = EL_FTQ_KIND_W + EL_FTQ_TAG_W;
  localparam integer HEAD_B1_LSB = HEAD_KEY_LSB + EL_KEY_W;
  localparam integer HEAD_B2_LSB = HEAD_B1_LSB + BW;
  localparam integer HEAD_FP_LSB = HEAD_B2_LSB + BW;
  localparam integer HEAD_CREATE_LSB = HEAD_FP_LSB + EL_FP_W;
  localparam integer HEAD_SLOT_LSB = HEAD_CREATE_LSB + 1;
  localparam integer HEAD_CTX_LSB = HEAD_SLOT_LSB + EL_SLOT_W;
  wire    [ EL_KEY_W-1:0] head_key = head_data[HEAD_KEY_LSB+:EL_KEY_W];
  wire    [       BW-1:0] head_bucket1 = head_data[HEAD_B1_LSB+:BW];
  wire    [       BW-1:0] head_bucket2 = head_data[HEAD_B2_LSB+:BW];
  wire    [  EL_FP_W-1:0] head_fp = head_data[HEAD_FP_LSB+:EL_FP_W];
  wire                    head_create = head_data[HEAD_CREATE_LSB];
  wire    [EL_SLOT_W-1:0] head_slot = head_data[HEAD_SLOT_LSB+:EL_SLOT_W];
  wire    [ EL_CTX_W-1:0] head_ctx = head_data[HEAD_CTX_LSB+:EL_CTX_W];
  wire                    head_lookup = head_kind == EL_FTQ_LOOKUP;
  wire    [       BW-1:0] head_lock1 = head_lookup ? head_bucket1 : head_slot[EL_SLOT_W-1:2];

  // ==========================================================================
  // Aging epochs
  // ==========================================================================
  reg     [          4:0] age_shift_q;
  reg     [          7:0] age_limit_q;
  reg     [          7:0] age_now_q;
  reg     [          4:0] age_shift;
  integer                 bit_index;

  always @(*) begin
    age_shift = 5'd0;
    for (bit_index = 7; bit_index < EL_TIME_W; bit_index = bit_index + 1) begin
      if (cfg_idle_timeout[bit_index]) begin
        age_shift = bit_index[4:0] - 5'd6;
      end
    end
  end

  // an epoch is the low byte of a shifted time
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_TIME_W-1:0] age_limit_full = cfg_idle_timeout >> age_shift_q;
  wire [EL_TIME_W-1:0] age_now_full = now >> age_shift_q;
  wire [EL_TIME_W-1:0] head_seen_full = head_ctx[EL_CTX_SEEN_LSB+:EL_TIME_W] >> age_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_shift_q <= 5'd0;
      age_limit_q <= 8'd0;
      age_now_q   <= 8'd0;
    end else begin
      age_shift_q <= age_shift;
      age_limit_q <= age_limit_full[7:0];
      age_now_q   <= age_now_full[7:0];
    end
  end

  // ==========================================================================
  // Operation table
  // ==========================================================================
  reg     [EL_FT_PHASE_W-1:0] op_phase                                        [0:OPS-1];
  reg     [              1:0] op_kind                                         [0:OPS-1];
  reg     [ EL_FTQ_TAG_W-1:0] op_tag                                          [0:OPS-1];
  reg     [      EL_FP_W-1:0] op_fp                                           [0:OPS-1];
  reg     [    EL_SLOT_W-1:0] op_slot                                         [0:OPS-1];
  reg     [              1:0] op_status                                       [0:OPS-1];
  reg     [              2:0] op_beats                                        [0:OPS-1];
  reg     [              1:0] op_writes                                       [0:OPS-1];
  reg                         op_create                                       [0:OPS-1];
  reg                         op_found                                        [0:OPS-1];
  reg                         op_space                                        [0:OPS-1];
  reg     [              2:0] op_free                                         [0:OPS-1];
  reg                         op_mismatch                                     [0:OPS-1];
  reg     [              7:0] op_age                                          [0:OPS-1];
  reg                         op_gen                                          [0:OPS-1];
  reg                         op_held                                         [0:OPS-1];

  wire    [          OPS-1:0] lock_valid;
  wire    [       OPS*BW-1:0] lock_bucket1;
  wire    [       OPS*BW-1:0] lock_bucket2;

  // ==========================================================================
  // Table clear
  // ==========================================================================
  reg                         clear_active_q;
  reg                         init_done_q;
  reg     [      CLEAR_W-1:0] clear_issued_q;
  reg     [      CLEAR_W-1:0] clear_pending_q;
  wire                        clear_issue;
  wire                        clear_all_issued = clear_issued_q == CLEAR_LAST;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  reg     [         OP_W-1:0] alloc_op;
  reg                         alloc_any;
  integer                     alloc_index;

  always @(*) begin
    alloc_op  = {OP_W{1'b0}};
    alloc_any = 1'b0;
    for (alloc_index = OPS - 1; alloc_index >= 0; alloc_index = alloc_index - 1) begin
      if (op_phase[alloc_index] == EL_FT_FREE) begin
        alloc_op  = alloc_index[OP_W-1:0];
        alloc_any = 1'b1;
      end
    end
  end

  wire head_busy;
  wire sweep_lock_busy;

  assign head_ready = head_valid && table_ready_q && alloc_any && !head_busy;

  // sweep scheduler
  reg [BW-1:0] sweep_bucket_q;
  reg [15:0] sweep_timer_q;
  reg sweep_due_q;
  reg sweep_active_q;
  reg [OP_W-1:0] sweep_op_q;
  wire              sweep_alloc = sweep_due_q && !sweep_active_q && alloc_any && !head_ready
                                  && !sweep_lock_busy && table_ready_q;

  wire alloc_valid = head_ready || sweep_alloc;
  wire [BW-1:0] alloc_bucket1 = head_ready ? head_lock1 : sweep_bucket_q;
  wire alloc_pair = head_ready && head_lookup;

  // ==========================================================================
  // Kick-out engine wires
  // ==========================================================================
  wire kick_busy;
  wire [OP_W-1:0] kick_op;
  wire kick_finish;
  wire kick_found;
  wire [EL_SLOT_W-1:0] kick_slot;
  wire kick_move;
  wire kick_ar_request;
  wire [EL_AXI_ADDR_W-1:0] kick_ar_addr;
  wire [EL_AXI_LEN_W-1:0] kick_ar_len;
  wire kick_aw_request;
  wire [EL_AXI_ADDR_W-1:0] kick_aw_addr;
  wire [EL_AXI_LEN_W-1:0] kick_aw_len;
  wire [EL_FT_WD_W-1:0] kick_aw_desc;
  wire kick_beat_block;
  wire [3:0] kick_beat_block_index;
  wire [1:0] kick_beat_slot_index;
  wire kick_lock_set;
  wire [2:0] kick_lock_set_index;
  wire [BW-1:0] kick_lock_set_bucket;
  wire kick_lock_clear;
  wire [2:0] kick_lock_clear_index;
  wire kick_lock_clear_all;
  wire [BW-1:0] kick_lock_query;
  wire kick_lock_busy;
  wire kick_probe_request;
  wire [EL_FP_W-1:0] kick_probe_fp;
  wire [EL_SLOT_W-1:0] kick_probe_slot;

  // ==========================================================================
  // Lock table
  // ==========================================================================
  wire free_valid;
  wire [OP_W-1:0] free_op;

  el_ftbl_lock u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .set_valid        (alloc_valid),
      .set_op           (alloc_op),
      .set_bucket1      (alloc_bucket1),
      .set_bucket2      (head_bucket2),
      .set_pair         (alloc_pair),
      .clear_valid      (free_valid),
      .clear_op         (free_op),
      .query_bucket1    (head_lock1),
      .query_bucket2    (head_bucket2),
      .query_pair       (head_lookup),
      .query_busy       (head_busy),
      .sweep_bucket     (sweep_bucket_q),
      .sweep_busy       (sweep_lock_busy),
      .kick_set_valid   (kick_lock_set),
      .kick_set_index   (kick_lock_set_index),
      .kick_set_bucket  (kick_lock_set_bucket),
      .kick_clear_valid (kick_lock_clear),
      .kick_clear_index (kick_lock_clear_index),
      .kick_clear_all   (kick_lock_clear_all),
      .kick_query_bucket(kick_lock_query),
      .kick_query_busy  (kick_lock_busy),
      .lock_valid       (lock_valid),
      .lock_bucket1     (lock_bucket1),
      .lock_bucket2     (lock_bucket2)
  );

  function automatic [BW-1:0] first_bucket(input [OP_W-1:0] op);
    first_bucket = lock_bucket1[op*BW+:BW];
  endfunction

  function automatic [BW-1:0] second_bucket(input [OP_W-1:0] op);
    second_bucket = lock_bucket2[op*BW+:BW];
  endfunction

  function automatic [EL_AXI_ADDR_W-1:0] block_address(input [BW-1:0] bucket);
    block_address = cfg_sig_base + {{(EL_AXI_ADDR_W - BW - 5) {1'b0}}, bucket, 5'd0};
  endfunction

  function automatic [EL_AXI_ADDR_W-1:0] slot_address(input [EL_SLOT_W-1:0] slot);
    slot_address = cfg_slot_base + {{(EL_AXI_ADDR_W - EL_SLOT_W - 7) {1'b0}}, slot, 7'd0};
  endfunction

  function automatic [OP_W-1:0] encode(input [OPS-1:0] onehot);
    integer position;
    begin
      encode = {OP_W{1'b0}};
      for (position = 0; position < OPS; position = position + 1) begin
        if (onehot[position]) begin
          encode = position[OP_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Read address issue
  // ==========================================================================
  reg     [          OPS-1:0] ar_request;
  wire    [          OPS-1:0] ar_grant;
  reg                         ar_valid_q;
  reg     [ EL_AXI_TAG_W-1:0] ar_tag_q;
  reg     [EL_AXI_ADDR_W-1:0] ar_addr_q;
  reg     [ EL_AXI_LEN_W-1:0] ar_len_q;

  integer                     ar_index;

  always @(*) begin
    for (ar_index = 0; ar_index < OPS; ar_index = ar_index + 1) begin
      ar_request[ar_index] = op_phase[ar_index] == EL_FT_SIG_FIRST
                          || op_phase[ar_index] == EL_FT_SIG_SECOND
                          || op_phase[ar_index] == EL_FT_SLOT_READ
                          || op_phase[ar_index] == EL_FT_BLOCK_READ
                          || op_phase[ar_index] == EL_FT_KEY_READ;
    end
  end

  wire                     ar_free = !ar_valid_q || axi_arready;
  wire                     kick_ar_taken = ar_free && kick_ar_request;
  wire                     ar_load = ar_free && |ar_request && !kick_ar_request;
  wire [         OP_W-1:0] ar_op = encode(ar_grant);
  wire [EL_FT_PHASE_W-1:0] ar_phase = op_phase[ar_op];

  el_rr_arb #(
      .N(OPS)
  ) u_ar_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ar_request),
      .grant (ar_grant),
      .accept(ar_load)
  );

  reg [EL_AXI_ADDR_W-1:0] ar_addr;
  reg [ EL_AXI_LEN_W-1:0] ar_len;

  always @(*) begin
    case (ar_phase)
      EL_FT_SIG_FIRST: begin
        ar_addr = block_address(first_bucket(ar_op));
        ar_len  = 8'd0;
      end
      EL_FT_SIG_SECOND: begin
        ar_addr = block_address(second_bucket(ar_op));
        ar_len  = 8'd0;
      end
      EL_FT_SLOT_READ: begin
        ar_addr = slot_address(op_slot[ar_op]);
        ar_len  = 8'd3;
      end
      EL_FT_KEY_READ: begin
        ar_addr = slot_address(op_slot[ar_op]);
        ar_len  = 8'd1;
      end
      default: begin
        ar_addr = block_address(first_bucket(ar_op));
        ar_len  = 8'd0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_tag_q   <= {EL_AXI_TAG_W{1'b0}};
      ar_addr_q  <= {EL_AXI_ADDR_W{1'b0}};
      ar_len_q   <= {EL_AXI_LEN_W{1'b0}};
    end else if (kick_ar_taken) begin
      ar_valid_q <= 1'b1;
      ar_tag_q   <= kick_op;
      ar_addr_q  <= kick_ar_addr;
      ar_len_q   <= kick_ar_len;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_tag_q   <= ar_op;
      ar_addr_q  <= ar_addr;
      ar_len_q   <= ar_len;
    end else if (axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign axi_arvalid = ar_valid_q;
  assign axi_artag   = ar_tag_q;
  assign axi_araddr  = ar_addr_q;
  assign axi_arlen   = ar_len_q;

  // ==========================================================================
  // Write address issue
  // ==========================================================================
  reg     [          OPS-1:0] aw_request;
  wire    [          OPS-1:0] aw_grant;
  reg                         aw_valid_q;
  reg     [ EL_AXI_TAG_W-1:0] aw_tag_q;
  reg     [EL_AXI_ADDR_W-1:0] aw_addr_q;
  reg     [ EL_AXI_LEN_W-1:0] aw_len_q;
  reg     [   EL_FT_WD_W-1:0] aw_desc_q;
  wire                        desc_ready;

  integer                     aw_index;

  always @(*) begin
    for (aw_index = 0; aw_index < OPS; aw_index = aw_index + 1) begin
      aw_request[aw_index] = op_phase[aw_index] == EL_FT_INSERT_SLOT
                          || op_phase[aw_index] == EL_FT_INSERT_SIG
                          || op_phase[aw_index] == EL_FT_CTX_WRITE
                          || op_phase[aw_index] == EL_FT_BLOCK_WRITE;
    end
  end

  // Write data may follow its address only after the arbiter took it, so the
  // descriptor enters the data queue at the handshake and a new address is
  // loaded only into an empty register.
  wire aw_free = !aw_valid_q;
  wire kick_aw_taken = aw_free && desc_ready && kick_aw_request;
  wire aw_load = aw_free && desc_ready && |aw_request && !clear_active_q && !kick_aw_request;
  wire [OP_W-1:0] aw_op = encode(aw_grant);
  wire [EL_FT_PHASE_W-1:0] aw_phase = op_phase[aw_op];

  assign clear_issue = clear_active_q && !clear_all_issued && aw_free && desc_ready;

  el_rr_arb #(
      .N(OPS)
  ) u_aw_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (aw_request),
      .grant (aw_grant),
      .accept(aw_load)
  );

  reg [EL_AXI_ADDR_W-1:0] aw_addr;
  reg [ EL_AXI_LEN_W-1:0] aw_len;
  reg [   EL_FT_WD_W-1:0] aw_desc;
  reg [             63:0] new_entry;
  reg [           BW-1:0] insert_bucket;

  always @(*) begin
    insert_bucket = op_slot[aw_op][EL_SLOT_W-1:2];
    new_entry = 64'd0;
    new_entry[EL_SIGE_VALID] = 1'b1;
    new_entry[EL_SIGE_FP_LSB+:EL_FP_W] = op_fp[aw_op];
    new_entry[EL_SIGE_AGE_LSB+:EL_SIGE_AGE_W] = op_age[aw_op];
    new_entry[EL_SIGE_GEN_LSB] = op_gen[aw_op];
    new_entry[EL_SIGE_HELD] = op_held[aw_op];

    aw_desc = {EL_FT_WD_W{1'b0}};
    aw_desc[EL_FT_WD_OP_LSB+:OP_W] = aw_op;
    aw_desc[EL_FT_WD_ENTRY_LSB+:2] = op_slot[aw_op][1:0];
    aw_desc[EL_FT_WD_VALUE_LSB+:64] = new_entry;
    case (aw_phase)
      EL_FT_INSERT_SLOT: begin
        aw_addr = slot_address(op_slot[aw_op]);
        aw_len = 8'd3;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_KEY;
        aw_desc[EL_FT_WD_LEN_LSB+:4] = 4'd3;
      end
      EL_FT_INSERT_SIG: begin
        aw_addr = block_address(insert_bucket);
        aw_len = 8'd0;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_SIG;
        aw_desc[EL_FT_WD_MODE_LSB+:2] = EL_FT_SIG_SET;
        aw_desc[EL_FT_WD_SELECT_LSB] = insert_bucket != first_bucket(aw_op);
      end
      EL_FT_CTX_WRITE: begin
        aw_addr = slot_address(op_slot[aw_op]) + 40'd64;
        aw_len = 8'd1;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_CTX;
        aw_desc[EL_FT_WD_LEN_LSB+:4] = 4'd1;
      end
      default: begin
        aw_addr = block_address(first_bucket(aw_op));
        aw_len = 8'd0;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_SIG;
        aw_desc[EL_FT_WD_MODE_LSB+:2] = (op_kind[aw_op] == EL_FT_KIND_WRITE) ? EL_FT_SIG_UPDATE
                                                                            : EL_FT_SIG_CLEAR;
      end
    endcase
  end

  wire [EL_FT_WD_W-1:0] clear_desc = {
    1'b0, 64'd0, 4'd15, 1'b0, 2'd0, EL_FT_SIG_CLEAR, EL_FT_WRITE_ZERO, {OP_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_tag_q   <= {EL_AXI_TAG_W{1'b0}};
      aw_addr_q  <= {EL_AXI_ADDR_W{1'b0}};
      aw_len_q   <= {EL_AXI_LEN_W{1'b0}};
      aw_desc_q  <= {EL_FT_WD_W{1'b0}};
    end else if (clear_issue) begin
      aw_valid_q <= 1'b1;
      aw_desc_q  <= clear_desc;
      aw_tag_q   <= {EL_AXI_TAG_W{1'b0}};
      aw_addr_q  <= cfg_sig_base + {{(EL_AXI_ADDR_W - CLEAR_W - 9) {1'b0}}, clear_issued_q, 9'd0};
      aw_len_q   <= CLEAR_LEN;
    end else if (kick_aw_taken) begin
      aw_valid_q <= 1'b1;
      aw_desc_q  <= kick_aw_desc;
      aw_tag_q   <= kick_op;
      aw_addr_q  <= kick_aw_addr;
      aw_len_q   <= kick_aw_len;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_desc_q  <= aw_desc;
      aw_tag_q   <= aw_op;
      aw_addr_q  <= aw_addr;
      aw_len_q   <= aw_len;
    end else if (axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign axi_awvalid = aw_valid_q;
  assign axi_awtag   = aw_tag_q;
  assign axi_awaddr  = aw_addr_q;
  assign axi_awlen   = aw_len_q;

  // ==========================================================================
  // Write data
  // ==========================================================================
  reg                      r_valid_q;
  reg  [         OP_W-1:0] r_op_q;
  reg  [EL_AXI_DATA_W-1:0] r_data_q;
  wire                     r_kick_beat;
  wire                     wdata_idle;
  wire                     r_sig_we;
  wire [           OP_W:0] r_sig_addr;

  el_ftbl_wdata u_wdata (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (aw_valid_q && axi_awready),
      .desc_ready     (desc_ready),
      .desc           (aw_desc_q),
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
      r_op_q    <= {OP_W{1'b0}};
    end else begin
      r_valid_q <= axi_rvalid;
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

  wire [EL_FT_PHASE_W-1:0] r_phase = op_phase[r_op_q];
  wire [              2:0] r_beat = op_beats[r_op_q];
  wire                     r_sig_beat = r_phase == EL_FT_SIG_SECOND || r_phase == EL_FT_SIG_WAIT;
  wire                     r_slot_beat = r_phase == EL_FT_SLOT_WAIT;
  wire                     r_block_beat = r_phase == EL_FT_BLOCK_WAIT;
  wire                     r_key_beat = r_phase == EL_FT_KEY_WAIT;
  assign r_kick_beat = r_phase == EL_FT_KICK;
  wire [BW-1:0] r_bucket = r_beat[0] ? second_bucket(r_op_q) : first_bucket(r_op_q);

  assign r_sig_we   = r_valid_q && (r_sig_beat || r_block_beat);
  assign r_sig_addr = {r_op_q, r_sig_beat && r_beat[0]};

  // entry compare
  reg           r_hit;
  reg     [1:0] r_hit_entry;
  reg           r_space;
  reg     [1:0] r_space_entry;
  reg           r_expired;
  reg     [1:0] r_expired_entry;
  reg     [7:0] r_age_gap;
  integer       entry_index;

  always @(*) begin
    r_hit = 1'b0;
    r_hit_entry = 2'd0;
    r_space = 1'b0;
    r_space_entry = 2'd0;
    r_expired = 1'b0;
    r_expired_entry = 2'd0;
    r_age_gap = 8'd0;
    for (entry_index = 3; entry_index >= 0; entry_index = entry_index - 1) begin
      if (r_data_q[entry_index*64+EL_SIGE_VALID]
          && r_data_q[entry_index*64+EL_SIGE_FP_LSB+:EL_FP_W] == op_fp[r_op_q]) begin
        r_hit = 1'b1;
        r_hit_entry = entry_index[1:0];
      end
      if (!r_data_q[entry_index*64+EL_SIGE_VALID]) begin
        r_space = 1'b1;
        r_space_entry = entry_index[1:0];
      end
      r_age_gap = age_now_q - r_data_q[entry_index*64+EL_SIGE_AGE_LSB+:EL_SIGE_AGE_W];
      if (r_data_q[entry_index*64+EL_SIGE_VALID] && r_age_gap > age_limit_q
          && entry_index >= {29'd0, op_free[r_op_q]}) begin
        r_expired = 1'b1;
        r_expired_entry = entry_index[1:0];
      end
    end
  end

  wire [63:0] r_expired_word = r_data_q[r_expired_entry*64+:64];
  wire r_key_low_equal = r_data_q == r_key[0+:EL_AXI_DATA_W];
  wire r_key_high_equal = r_data_q[0+:KEY_HIGH_W] == r_key[EL_AXI_DATA_W+:KEY_HIGH_W];
  wire r_may_create = op_create[r_op_q] || cfg_untracked == 2'd0;

  wire r_low_we = r_valid_q && ((r_slot_beat && r_beat == 3'd2) || (r_key_beat && r_beat == 3'd0));
  wire r_high_we = r_valid_q && ((r_slot_beat && r_beat == 3'd3) || (r_key_beat && r_beat == 3'd1));

  // ==========================================================================
  // Probe
  // ==========================================================================
  localparam [1:0] PROBE_IDLE = 2'd0;
  localparam [1:0] PROBE_SEND = 2'd1;
  localparam [1:0] PROBE_WAIT = 2'd2;

  reg [1:0] probe_state_q;
  reg probe_kick_q;
  reg [EL_FP_W-1:0] probe_fp_q;
  reg [EL_SLOT_W-1:0] probe_slot_q;
  wire probe_sweep = sweep_active_q && op_phase[sweep_op_q] == EL_FT_PROBE;
  wire probe_start = probe_state_q == PROBE_IDLE && (kick_probe_request || probe_sweep);
  wire kick_probe_taken = probe_state_q == PROBE_IDLE && kick_probe_request;
  wire probe_answer = probe_state_q == PROBE_WAIT && fc_probe_rvalid && !probe_kick_q;
  wire kick_probe_answer = probe_state_q == PROBE_WAIT && fc_probe_rvalid && probe_kick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_kick_q <= 1'b0;
      probe_fp_q   <= {EL_FP_W{1'b0}};
      probe_slot_q <= {EL_SLOT_W{1'b0}};
    end else if (probe_start) begin
      probe_kick_q <= kick_probe_request;
      probe_fp_q   <= kick_probe_request ? kick_probe_fp : op_fp[sweep_op_q];
      probe_slot_q <= kick_probe_request ? kick_probe_slot : op_slot[sweep_op_q];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_state_q <= PROBE_IDLE;
    end else begin
      case (probe_state_q)
        PROBE_IDLE: if (probe_start) probe_state_q <= PROBE_SEND;
        PROBE_SEND: if (fc_probe_ready) probe_state_q <= PROBE_WAIT;
        default:    if (fc_probe_rvalid) probe_state_q <= PROBE_IDLE;
      endcase
    end
  end

  assign fc_probe_valid = probe_state_q == PROBE_SEND;
  assign fc_probe_fp    = probe_fp_q;
  assign fc_probe_slot  = probe_slot_q;

  // ==========================================================================
  // Kick-out engine
  // ==========================================================================
  reg     [OP_W-1:0] kick_wait_op;
  reg                kick_wait_any;
  integer            kick_index;

  always @(*) begin
    kick_wait_op  = {OP_W{1'b0}};
    kick_wait_any = 1'b0;
    for (kick_index = OPS - 1; kick_index >= 0; kick_index = kick_index - 1) begin
      if (op_phase[kick_index] == EL_FT_KICK_WAIT) begin
        kick_wait_op  = kick_index[OP_W-1:0];
        kick_wait_any = 1'b1;
      end
    end
  end

  wire kick_start = kick_wait_any && !kick_busy;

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
      .kick_op          (kick_op),
      .finish_valid     (kick_finish),
      .finish_found     (kick_found),
      .finish_slot      (kick_slot),
      .move_done        (kick_move),
      .ar_request       (kick_ar_request),
      .ar_addr          (kick_ar_addr),
      .ar_len           (kick_ar_len),
      .ar_taken         (kick_ar_taken),
      .aw_request       (kick_aw_request),
      .aw_addr          (kick_aw_addr),
      .aw_len           (kick_aw_len),
      .aw_desc          (kick_aw_desc),
      .aw_taken         (kick_aw_taken),
      .writes_done      (op_writes[kick_op] == 2'd0),
      .beat_valid       (r_valid_q && r_kick_beat),
      .beat_data        (r_data_q),
      .beat_block       (kick_beat_block),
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
      .probe_request    (kick_probe_request),
      .probe_taken      (kick_probe_taken),
      .probe_fp         (kick_probe_fp),
      .probe_slot       (kick_probe_slot),
      .probe_answer     (kick_probe_answer),
      .probe_hit        (fc_probe_hit),
      .cfg_sig_base     (cfg_sig_base),
      .cfg_slot_base    (cfg_slot_base)
  );

  // ==========================================================================
  // Answers
  // ==========================================================================
  reg     [ OPS-1:0] build_request;
  wire    [OP_W-1:0] build_op_q;
  wire               build_done;
  wire               respond_idle;
  wire               build_sweep = op_kind[build_op_q] == EL_FT_KIND_SWEEP;
  integer            build_index;

  always @(*) begin
    for (build_index = 0; build_index < OPS; build_index = build_index + 1) begin
      build_request[build_index] = op_phase[build_index] == EL_FT_RESPOND;
    end
  end

  el_ftbl_respond #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_respond (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (build_request),
      .answer_op     (build_op_q),
      .answer_done   (build_done),
      .op_kind       (op_kind[build_op_q]),
      .op_status     (op_status[build_op_q]),
      .op_tag        (op_tag[build_op_q]),
      .op_slot       (op_slot[build_op_q]),
      .op_fp         (op_fp[build_op_q]),
      .op_gen        (op_gen[build_op_q]),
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
      .cnt_inc       (cnt_inc),
      .gen_dec_valid (gen_dec_valid),
      .gen_dec_gen   (gen_dec_gen),
      .idle          (respond_idle)
  );

  assign free_valid = build_done;
  assign free_op    = build_op_q;

  // ==========================================================================
  // Operation updates
  // ==========================================================================
  wire               b_op_fire = axi_bvalid && !clear_active_q;
  wire    [OP_W-1:0] b_op = axi_btag;
  reg     [     1:0] writes_next                               [0:OPS-1];
  integer            count_index;
  integer            update_index;

  always @(*) begin
    for (count_index = 0; count_index < OPS; count_index = count_index + 1) begin
      writes_next[count_index] = op_writes[count_index]
          + {1'b0, (aw_load && aw_op == count_index[OP_W-1:0])
                   || (kick_aw_taken && kick_op == count_index[OP_W-1:0])}
          - {1'b0, b_op_fire && b_op == count_index[OP_W-1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (update_index = 0; update_index < OPS; update_index = update_index + 1) begin
        op_phase[update_index]  <= EL_FT_FREE;
        op_writes[update_index] <= 2'd0;
        op_beats[update_index]  <= 3'd0;
      end
    end else begin
      // write responses
      for (update_index = 0; update_index < OPS; update_index = update_index + 1) begin
        op_writes[update_index] <= writes_next[update_index];
        if (op_phase[update_index] == EL_FT_WRITE_WAIT && writes_next[update_index] == 2'd0) begin
          op_phase[update_index] <= EL_FT_RESPOND;
        end
      end

      // allocation
      if (alloc_valid) begin
        op_kind[alloc_op]     <= head_ready ? head_kind : EL_FT_KIND_SWEEP;
        op_beats[alloc_op]    <= 3'd0;
        op_found[alloc_op]    <= 1'b0;
        op_space[alloc_op]    <= 1'b0;
        op_mismatch[alloc_op] <= 1'b0;
        op_status[alloc_op]   <= SWEEP_NONE;
        if (head_ready) begin
          op_phase[alloc_op] <= head_lookup ? EL_FT_SIG_FIRST : EL_FT_BLOCK_READ;
          op_tag[alloc_op] <= head_tag;
          op_fp[alloc_op] <= head_fp;
          op_slot[alloc_op] <= head_slot;
          op_create[alloc_op] <= head_create;
          op_age[alloc_op] <= head_lookup ? age_now_q : head_seen_full[7:0];
          op_gen[alloc_op] <= head_lookup ? 1'b0 : head_ctx[EL_CTX_GEN_LSB];
          op_held[alloc_op]   <= !head_lookup
              && (|head_ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4]
                  || |head_ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4]);
        end else begin
          op_phase[alloc_op]  <= EL_FT_BLOCK_READ;
          op_create[alloc_op] <= 1'b0;
          op_free[alloc_op]   <= 3'd0;
        end
      end

      // read address issued
      if (ar_load) begin
        case (ar_phase)
          EL_FT_SIG_FIRST: begin
            op_phase[ar_op] <= EL_FT_SIG_SECOND;
            op_beats[ar_op] <= 3'd0;
          end
          EL_FT_SIG_SECOND: op_phase[ar_op] <= EL_FT_SIG_WAIT;
          EL_FT_SLOT_READ: begin
            op_phase[ar_op] <= EL_FT_SLOT_WAIT;
            op_beats[ar_op] <= 3'd0;
          end
          EL_FT_KEY_READ: begin
            op_phase[ar_op] <= EL_FT_KEY_WAIT;
            op_beats[ar_op] <= 3'd0;
          end
          default: begin
            op_phase[ar_op] <= EL_FT_BLOCK_WAIT;
            op_beats[ar_op] <= 3'd0;
          end
        endcase
      end

      // write address issued
      if (aw_load) begin
        case (aw_phase)
          EL_FT_INSERT_SLOT: op_phase[aw_op] <= EL_FT_INSERT_SIG;
          EL_FT_CTX_WRITE:   op_phase[aw_op] <= EL_FT_BLOCK_WRITE;
          default:           op_phase[aw_op] <= EL_FT_WRITE_WAIT;
        endcase
      end

      // read data
      if (r_valid_q) begin
        op_beats[r_op_q] <= r_beat + 3'd1;
        if (r_sig_beat) begin
          if (!op_found[r_op_q] && r_hit) begin
            op_found[r_op_q] <= 1'b1;
            op_slot[r_op_q]  <= {r_bucket, r_hit_entry};
          end
          if (!op_space[r_op_q] && r_space) begin
            op_space[r_op_q] <= 1'b1;
            op_free[r_op_q]  <= {r_beat[0], r_space_entry};
          end
          if (r_beat[0]) begin
            if (op_found[r_op_q] || r_hit) begin
              op_phase[r_op_q] <= EL_FT_SLOT_READ;
            end else if (!r_may_create) begin
              op_status[r_op_q] <= EL_LKS_ABSENT;
              op_phase[r_op_q]  <= EL_FT_RESPOND;
            end else if (op_space[r_op_q]) begin
              op_slot[r_op_q] <= {
                (op_free[r_op_q][2] ? second_bucket(r_op_q) : first_bucket(r_op_q)),
                op_free[r_op_q][1:0]
              };
              op_status[r_op_q] <= EL_LKS_NEW;
              op_phase[r_op_q] <= EL_FT_INSERT_SLOT;
            end else if (r_space) begin
              op_slot[r_op_q]   <= {r_bucket, r_space_entry};
              op_status[r_op_q] <= EL_LKS_NEW;
              op_phase[r_op_q]  <= EL_FT_INSERT_SLOT;
            end else begin
              op_phase[r_op_q] <= EL_FT_KICK_WAIT;
            end
          end
        end
        if (r_slot_beat) begin
          if ((r_beat == 3'd0 && !r_key_low_equal) || (r_beat == 3'd1 && !r_key_high_equal)) begin
            op_mismatch[r_op_q] <= 1'b1;
          end
          if (r_beat == 3'd3) begin
            op_status[r_op_q] <= op_mismatch[r_op_q] ? EL_LKS_FULL : EL_LKS_HIT;
            op_phase[r_op_q]  <= EL_FT_RESPOND;
          end
        end
        if (r_block_beat) begin
          if (op_kind[r_op_q] == EL_FT_KIND_WRITE) begin
            op_phase[r_op_q] <= EL_FT_CTX_WRITE;
          end else if (op_kind[r_op_q] == EL_FT_KIND_DELETE) begin
            op_phase[r_op_q] <= EL_FT_BLOCK_WRITE;
          end else if (r_expired) begin
            op_slot[r_op_q]  <= {first_bucket(r_op_q), r_expired_entry};
            op_fp[r_op_q]    <= r_expired_word[EL_SIGE_FP_LSB+:EL_FP_W];
            op_gen[r_op_q]   <= r_expired_word[EL_SIGE_GEN_LSB];
            op_held[r_op_q]  <= r_expired_word[EL_SIGE_HELD];
            op_phase[r_op_q] <= EL_FT_PROBE;
          end else begin
            op_phase[r_op_q] <= EL_FT_RESPOND;
          end
        end
        if (r_key_beat && r_beat == 3'd1) begin
          op_phase[r_op_q] <= EL_FT_RESPOND;
        end
      end

      // probe answer
      // An on-chip flow is skipped and the block is read again for the
      // next expired entry, so one cached flow cannot shield its bucket.
      if (probe_answer) begin
        if (fc_probe_hit && op_slot[sweep_op_q][1:0] == 2'd3) begin
          op_phase[sweep_op_q] <= EL_FT_RESPOND;
        end else if (fc_probe_hit) begin
          op_free[sweep_op_q]  <= {1'b0, op_slot[sweep_op_q][1:0]} + 3'd1;
          op_phase[sweep_op_q] <= EL_FT_BLOCK_READ;
        end else if (op_held[sweep_op_q]) begin
          op_status[sweep_op_q] <= SWEEP_LOAD;
          op_phase[sweep_op_q]  <= EL_FT_KEY_READ;
        end else begin
          op_status[sweep_op_q] <= SWEEP_AGED;
          op_phase[sweep_op_q]  <= EL_FT_BLOCK_WRITE;
        end
      end

      // kick-out
      if (kick_start) begin
        op_phase[kick_wait_op] <= EL_FT_KICK;
      end
      if (kick_finish) begin
        if (kick_found) begin
          op_slot[kick_op]   <= kick_slot;
          op_status[kick_op] <= EL_LKS_NEW;
          op_phase[kick_op]  <= EL_FT_INSERT_SLOT;
        end else begin
          op_status[kick_op] <= EL_LKS_FULL;
          op_phase[kick_op]  <= EL_FT_RESPOND;
        end
      end

      // response sent
      if (build_done) begin
        op_phase[build_op_q] <= EL_FT_FREE;
      end
    end
  end

  // ==========================================================================
  // Sweep scheduler
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_bucket_q <= {BW{1'b0}};
      sweep_timer_q  <= 16'd0;
      sweep_due_q    <= 1'b0;
      sweep_active_q <= 1'b0;
      sweep_op_q     <= {OP_W{1'b0}};
    end else begin
      if (!table_ready_q || cfg_sweep_rate == 16'd0) begin
        sweep_timer_q <= cfg_sweep_rate;
        sweep_due_q   <= 1'b0;
      end else if (sweep_alloc) begin
        sweep_timer_q <= cfg_sweep_rate;
        sweep_due_q   <= 1'b0;
      end else if (sweep_timer_q != 16'd0) begin
        sweep_timer_q <= sweep_timer_q - 16'd1;
      end else begin
        sweep_due_q <= 1'b1;
      end
      if (sweep_alloc) begin
        sweep_active_q <= 1'b1;
        sweep_op_q     <= alloc_op;
        sweep_bucket_q <= (sweep_bucket_q + BUCKET_ONE) & BUCKET_MASK;
      end else if (build_done && build_sweep) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Table clear
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q  <= 1'b0;
      table_ready_q   <= 1'b0;
      init_done_q     <= 1'b0;
      clear_issued_q  <= {CLEAR_W{1'b0}};
      clear_pending_q <= {CLEAR_W{1'b0}};
    end else begin
      init_done_q <= 1'b0;
      if (init_start && !clear_active_q) begin
        clear_active_q  <= 1'b1;
        table_ready_q   <= 1'b0;
        clear_issued_q  <= {CLEAR_W{1'b0}};
        clear_pending_q <= {CLEAR_W{1'b0}};
      end else if (clear_active_q) begin
        if (clear_issue) begin
          clear_issued_q <= clear_issued_q + 1'b1;
        end
        if (clear_issue && !axi_bvalid) begin
          clear_pending_q <= clear_pending_q + 1'b1;
        end else if (!clear_issue && axi_bvalid) begin
          clear_pending_q <= clear_pending_q - 1'b1;
        end
        if (clear_all_issued && clear_pending_q == {CLEAR_W{1'b0}} && wdata_idle && !aw_valid_q) begin
          clear_active_q <= 1'b0;
          table_ready_q  <= 1'b1;
          init_done_q    <= 1'b1;
        end
      end
    end
  end

  assign init_done = init_done_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = !clear_active_q && !(|lock_valid) && head_count == 2'd0 && wdata_idle
                && !ar_valid_q && !aw_valid_q && respond_idle
                && probe_state_q == PROBE_IDLE && !r_valid_q && !kick_busy;

endmodule
