// ============================================================================
// el_ftbl_respond.v : flow table answers, aged loads and events
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_respond #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    // operations ready to answer
    input  wire [ EL_FT_OPS-1:0] request,
    output wire [EL_FT_OP_W-1:0] answer_op,
    output wire                  answer_done,

    // fields of the answered operation
    input wire [             1:0] op_kind,
    input wire [    EL_LKS_W-1:0] op_status,
    input wire                    op_error,
    input wire                    op_read_error,
    input wire [EL_FTQ_TAG_W-1:0] op_tag,
    input wire [   EL_SLOT_W-1:0] op_slot,
    input wire [     EL_FP_W-1:0] op_fp,
    input wire                    op_gen,
    input wire                    op_lost,
    input wire                    op_held,
    input wire [ EL_BUCKET_W-1:0] op_bucket,

    // contexts and keys read from the table
    input wire                     read_low_we,
    input wire                     read_high_we,
    input wire [   EL_FT_OP_W-1:0] read_addr,
    input wire [EL_AXI_DATA_W-1:0] read_data,

    // responses to the flow cache
    output wire                     fc_rsp_valid,
    input  wire                     fc_rsp_ready,
    output wire [EL_FTQ_KIND_W-1:0] fc_rsp_kind,
    output wire [ EL_FTQ_TAG_W-1:0] fc_rsp_tag,
    output wire [     EL_LKS_W-1:0] fc_rsp_status,
    output wire [    EL_SLOT_W-1:0] fc_rsp_slot,
    output wire [     EL_CTX_W-1:0] fc_rsp_ctx,

    // aged flows with held segments
    output wire                   fc_age_valid,
    input  wire                   fc_age_ready,
    output wire [   EL_KEY_W-1:0] fc_age_key,
    output wire [EL_BUCKET_W-1:0] fc_age_bucket1,
    output wire [EL_BUCKET_W-1:0] fc_age_bucket2,
    output wire [    EL_FP_W-1:0] fc_age_fp,

    // events and counts
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,
    input  wire                  kick_move,
    output wire                  age_start,
    output wire                  age_block,
    output wire [           4:0] cnt_inc,
    output wire                  gen_dec_valid,
    output wire [  EL_GEN_W-1:0] gen_dec_gen,
    output wire                  idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer OPS = EL_FT_OPS;
  localparam integer OP_W = EL_FT_OP_W;
  localparam integer BW = EL_BUCKET_W;
  localparam [BW-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  localparam [BW-1:0] BUCKET_ONE = 1;

  // ==========================================================================
  // Selection
  // ==========================================================================
  reg  [     1:0] build_state_q;
  reg  [OP_W-1:0] build_op_q;
  wire [ OPS-1:0] build_grant;
  wire            build_any;
  wire [OP_W-1:0] build_pick;
  wire            build_done;
  wire            build_accept = (build_state_q == EL_FT_BUILD_IDLE || build_done) && build_any;

  // Requests are registered, so the operation answered in the last cycle is
  // still in them, and so is the one being built. The next answer is picked
  // in the cycle in which the current one leaves.
  reg  [ OPS-1:0] request_q;
  reg             answered_q;
  reg  [OP_W-1:0] answered_op_q;
  wire            building = build_state_q != EL_FT_BUILD_IDLE;
  wire [ OPS-1:0] answered_mask = {{(OPS - 1) {1'b0}}, answered_q} << answered_op_q;
  wire [ OPS-1:0] building_mask = {{(OPS - 1) {1'b0}}, building} << build_op_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q     <= {OPS{1'b0}};
      answered_q    <= 1'b0;
      answered_op_q <= {OP_W{1'b0}};
    end else begin
      request_q     <= request;
      answered_q    <= build_done;
      answered_op_q <= build_op_q;
    end
  end

  el_ftbl_pick u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request_q & ~answered_mask & ~building_mask),
      .accept (build_accept),
      .any    (build_any),
      .grant  (build_grant),
      .index  (build_pick)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_grant = ^build_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Read contexts
  // ==========================================================================
  wire [EL_AXI_DATA_W-1:0] read_low;
  wire [EL_AXI_DATA_W-1:0] read_high;

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(OPS)
  ) u_read_low (
      .clk  (clk),
      .re   (build_accept),
      .raddr(build_pick),
      .rdata(read_low),
      .we   (read_low_we),
      .waddr(read_addr),
      .wdata(read_data)
  );

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(OPS)
  ) u_read_high (
      .clk  (clk),
      .re   (build_accept),
      .raddr(build_pick),
      .rdata(read_high),
      .we   (read_high_we),
      .waddr(read_addr),
      .wdata(read_data)
  );

  // ==========================================================================
  // Answer
  // ==========================================================================
  wire rsp_in_ready;
  reg  age_valid_q;

  // An operation hit by a DRAM error answers as usual, but raises no
  // TABLE_FULL event and counts nothing: the error itself is counted. An
  // insert refused only for failed writes keeps its frame, so it is counted
  // and reported as a full table.
  wire build_sweep = op_kind == EL_FT_KIND_SWEEP;
  wire build_full = op_kind == EL_FT_KIND_LOOKUP && op_status == EL_LKS_FULL && !op_read_error;
  wire build_load = build_sweep && op_status == EL_FT_SWEEP_LOAD && !op_error;
  wire build_write = op_kind == EL_FT_KIND_WRITE;
  wire build_write_load = build_write && op_status == EL_FT_SWEEP_LOAD && !op_read_error;
  wire build_any_load = build_load || build_write_load;
  wire build_delete = op_kind == EL_FT_KIND_DELETE;
  wire build_aged = build_sweep && op_status == EL_FT_SWEEP_AGED && !op_error;
  wire delete_aged = build_delete && op_status == EL_FT_SWEEP_AGED;
  assign build_done = build_state_q == EL_FT_BUILD_OUT && (!build_any_load || !age_valid_q)
                    && (build_sweep || rsp_in_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state_q <= EL_FT_BUILD_IDLE;
      build_op_q    <= {OP_W{1'b0}};
    end else begin
      case (build_state_q)
        EL_FT_BUILD_IDLE: begin
          if (build_accept) begin
            build_op_q    <= build_pick;
            build_state_q <= EL_FT_BUILD_READ;
          end
        end
        EL_FT_BUILD_READ: build_state_q <= EL_FT_BUILD_OUT;
        default: begin
          if (build_accept) begin
            build_op_q    <= build_pick;
            build_state_q <= EL_FT_BUILD_READ;
          end else if (build_done) begin
            build_state_q <= EL_FT_BUILD_IDLE;
          end
        end
      endcase
    end
  end

  assign answer_op   = build_op_q;
  assign answer_done = build_done;

  // ==========================================================================
  // Response channel
  // ==========================================================================
  wire [EL_FTQ_KIND_W-1:0] rsp_kind = (op_kind == EL_FT_KIND_LOOKUP) ? EL_FTQ_LOOKUP :
                                      (op_kind == EL_FT_KIND_WRITE) ? EL_FTQ_WRITE : EL_FTQ_DELETE;
  wire rsp_hit = op_kind == EL_FT_KIND_LOOKUP && op_status == EL_LKS_HIT;
  wire rsp_lost = op_kind == EL_FT_KIND_LOOKUP && op_status == EL_LKS_NEW && op_lost;
  wire [EL_LKS_W-1:0] rsp_status = (build_delete || build_write) ? {EL_LKS_W{1'b0}} : op_status;

  // A flow that lost its state gets a zero context that carries its
  // generation and the marks for el_tcp.
  reg [EL_CTX_W-1:0] lost_ctx;

  always @(*) begin
    lost_ctx                   = {EL_CTX_W{1'b0}};
    lost_ctx[EL_CTX_GEN_LSB]   = op_gen;
    lost_ctx[EL_CTX_LOST]      = 1'b1;
    lost_ctx[EL_CTX_LOST_LIST] = op_held;
  end

  wire [EL_CTX_W-1:0] rsp_ctx = rsp_hit ? {read_high, read_low}
                              : rsp_lost ? lost_ctx : {EL_CTX_W{1'b0}};
  wire rsp_full = op_kind == EL_FT_KIND_LOOKUP && op_status == EL_LKS_FULL;
  wire [EL_SLOT_W-1:0] rsp_slot = !rsp_full ? op_slot
                                : op_read_error ? EL_FTQ_FULL_ERROR[EL_SLOT_W-1:0]
                                           : EL_FTQ_FULL_REFUSED[EL_SLOT_W-1:0];
  wire [EL_FT_RSP_W-1:0] rsp_data;
  wire [1:0] rsp_count;

  el_fifo #(
      .WIDTH(EL_FT_RSP_W),
      .DEPTH(2)
  ) u_response (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_done && !build_sweep),
      .in_ready (rsp_in_ready),
      .in_data  ({rsp_ctx, rsp_slot, rsp_status, op_tag, rsp_kind}),
      .out_valid(fc_rsp_valid),
      .out_ready(fc_rsp_ready),
      .out_data (rsp_data),
      .count    (rsp_count)
  );

  assign fc_rsp_kind   = rsp_data[0+:EL_FTQ_KIND_W];
  assign fc_rsp_tag    = rsp_data[EL_FTQ_KIND_W+:EL_FTQ_TAG_W];
  assign fc_rsp_status = rsp_data[EL_FTQ_KIND_W+EL_FTQ_TAG_W+:EL_LKS_W];
  assign fc_rsp_slot   = rsp_data[EL_FTQ_KIND_W+EL_FTQ_TAG_W+EL_LKS_W+:EL_SLOT_W];
  assign fc_rsp_ctx    = rsp_data[EL_FTQ_KIND_W+EL_FTQ_TAG_W+EL_LKS_W+EL_SLOT_W+:EL_CTX_W];

  // ==========================================================================
  // Aged flow load
  // ==========================================================================
  reg  [EL_KEY_W-1:0] age_key_q;
  reg  [      BW-1:0] age_bucket1_q;
  reg  [      BW-1:0] age_bucket2_q;
  reg  [ EL_FP_W-1:0] age_fp_q;
  wire [      BW-1:0] distance_raw = (op_fp[22:0] ^ op_fp[46:24]) & BUCKET_MASK;
  wire [      BW-1:0] distance = (distance_raw == {BW{1'b0}}) ? BUCKET_ONE : distance_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_valid_q <= 1'b0;
    end else if (build_done && build_any_load) begin
      age_valid_q <= 1'b1;
    end else if (fc_age_ready) begin
      age_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (build_done && build_any_load) begin
      age_key_q     <= {read_high[0+:EL_FT_KEY_HIGH_W], read_low};
      age_bucket1_q <= op_bucket;
      age_bucket2_q <= op_bucket ^ distance;
      age_fp_q      <= op_fp;
    end
  end

  // A load is not picked while the age port or the builder holds another,
  // because an answer that waits for the port would hold back the fills
  // that free the miss entries the flow cache needs to take the port.
  assign age_start      = build_done && build_any_load;
  assign age_block      = age_valid_q || (building && build_any_load);

  assign fc_age_valid   = age_valid_q;
  assign fc_age_key     = age_key_q;
  assign fc_age_bucket1 = age_bucket1_q;
  assign fc_age_bucket2 = age_bucket2_q;
  assign fc_age_fp      = age_fp_q;

  // ==========================================================================
  // Table-full events
  // ==========================================================================
  // A refusal never waits for the event port. The records wait in a short
  // queue, and a refusal that finds it full is counted but writes no record.
  wire          event_ready;
  wire          event_out_valid;
  wire [BW-1:0] event_bucket;
  wire [   2:0] event_count;

  el_fifo #(
      .WIDTH(BW),
      .DEPTH(EL_FT_EVENTS)
  ) u_event (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_done && build_full),
      .in_ready (event_ready),
      .in_data  (op_bucket),
      .out_valid(event_out_valid),
      .out_ready(evq_ready),
      .out_data (event_bucket),
      .count    (event_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_event_ready = event_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [EL_EVENT_W-1:0] event_record;

  always @(*) begin
    event_record                    = {EL_EVENT_W{1'b0}};
    event_record[EL_EV_TYPE_LSB+:8] = EL_EVT_TABLE_FULL;
    event_record[EL_EV_AUX_LSB+:BW] = event_bucket;
  end

  assign evq_valid = event_out_valid;
  assign evq_event = event_record;

  // ==========================================================================
  // Counters and generation count
  // ==========================================================================
  // a flow that lost its state is found, not inserted
  wire       build_insert = op_kind == EL_FT_KIND_LOOKUP && op_status == EL_LKS_NEW && !op_lost;
  reg  [4:0] cnt_q;
  reg        gen_dec_q;
  reg        gen_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q       <= 5'd0;
      gen_dec_q   <= 1'b0;
      gen_value_q <= 1'b0;
    end else begin
      cnt_q[0]    <= build_done && build_insert;
      cnt_q[1]    <= kick_move;
      cnt_q[2]    <= build_done && build_full;
      cnt_q[3]    <= build_done && build_delete && !delete_aged && !op_error;
      cnt_q[4]    <= build_done && (build_aged || (delete_aged && !op_error));
      gen_dec_q   <= build_done && build_aged;
      gen_value_q <= op_gen;
    end
  end

  assign cnt_inc = cnt_q;
  assign gen_dec_valid = gen_dec_q;
  assign gen_dec_gen = gen_value_q;
  assign idle = build_state_q == EL_FT_BUILD_IDLE && rsp_count == 2'd0 && !age_valid_q
                && event_count == 3'd0;

endmodule
