// ============================================================================
// el_fcache_records.v : wait-list records and L3 queue records
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_records #(
    parameter integer NODES = EL_FC_NODES,
    parameter integer OWNER_W = EL_FC_OWNER_W,
    parameter integer MISS_W = EL_FC_MISS_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer NODE_W = EL_FC_NODE_W,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer KEY_W = EL_KEY_W,
    parameter integer BUCKET_W = EL_BUCKET_W,
    parameter integer FLOW_W = SET_W + WAY_W,
    // derived, never set by an instance
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer FCQ_W = EL_FCQ_W + (FLOW_W - EL_FLOW_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (MISS_W - EL_FC_MISS_W) + (SLOT_W - EL_SLOT_W) + (FP_HI_W - EL_FC_FP_HI_W),
    parameter integer FCP_W = EL_FCP_W + (SET_W - EL_CACHE_SET_W) + (WAY_W - EL_FC_WAY_W) +
        (OWNER_W - EL_FC_OWNER_W) + (SLOT_W - EL_SLOT_W) + (VICTIM_W - EL_FC_VICTIM_W) +
        (FP_W - EL_FP_W) + (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W),
    parameter integer FCF_W = EL_FCF_W + (FP_W - EL_FP_W) + (SLOT_W - EL_SLOT_W) +
        (KEY_W - EL_KEY_W) + 2 * (BUCKET_W - EL_BUCKET_W)
) (
    input wire clk,
    input wire rst_n,

    // replay read in L2
    input wire              replay_read,
    input wire [NODE_W-1:0] replay_head,

    // L3 write record
    input wire                  l3_valid,
    // the kind, owner, status and slot of the operation are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     FCP_W-1:0] l3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  w_push,
    input wire [    NODE_W-1:0] w_push_node,
    input wire                  w_cmd,
    input wire [     FCQ_W-1:0] w_cmd_data,
    input wire                  w_cmd_pool,
    input wire                  w_req,
    input wire [  EL_FCG_W-1:0] w_req_source,
    input wire                  w_req_create,
    input wire [   FP_HI_W-1:0] w_req_fp_hi,
    input wire [    SLOT_W-1:0] w_req_slot,
    input wire [2*BUCKET_W-1:0] w_req_buckets,
    input wire [   OWNER_W-1:0] w_own,
    input wire [      FP_W-1:0] w_own_fp,
    input wire [     KEY_W-1:0] w_key,
    input wire [  VICTIM_W-1:0] w_vic,
    input wire [      FP_W-1:0] w_vic_fp,
    input wire [    SLOT_W-1:0] w_vic_slot,
    input wire                  w_probe,
    input wire                  w_probe_hit,
    input wire [           2:0] w_cnt,

    // queue records
    output reg             cmd_valid,
    output reg [FCQ_W-1:0] cmd_data,
    output reg             req_valid,
    output reg [FCF_W-1:0] req_data,
    output reg             probe_rvalid,
    output reg             probe_hit,
    output reg [      2:0] cnt_inc
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer FP_SHIFT = FP_W - EL_FP_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;
  localparam integer VICTIM_SHIFT = VICTIM_W - EL_FC_VICTIM_W;
  localparam integer KEY_SHIFT = KEY_W - EL_KEY_W;
  localparam integer BUCKET_SHIFT = BUCKET_W - EL_BUCKET_W;

  localparam integer FCQ_PKT_LSB = EL_FCQ_PKT_LSB + FLOW_SHIFT;
  localparam integer FCP_WAY_LSB = EL_FCP_WAY_LSB + SET_SHIFT;
  localparam integer FCP_PKT_LSB = EL_FCP_PKT_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_KEY_LSB = EL_FCP_KEY_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT +
      SLOT_SHIFT + VICTIM_SHIFT;
  localparam integer FCP_B1_LSB = EL_FCP_B1_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT;
  localparam integer FCP_FP_LSB = EL_FCP_FP_LSB + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCF_CREATE = EL_FCF_CREATE + FP_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCF_AGED = EL_FCF_AGED + FP_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCF_SLOT_LSB = EL_FCF_SLOT_LSB + FP_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;

  wire [   SET_W-1:0] l3_set = l3_op[EL_FCP_SET_LSB+:SET_W];
  wire [   WAY_W-1:0] l3_way = l3_op[FCP_WAY_LSB+:WAY_W];
  wire [EL_PKT_W-1:0] l3_pkt = l3_op[FCP_PKT_LSB+:EL_PKT_W];
  localparam integer FCF_B1_LSB = EL_FCF_B1_LSB + KEY_SHIFT;
  localparam integer FCF_FP_LSB = EL_FCF_FP_LSB + KEY_SHIFT + 2 * BUCKET_SHIFT;

  // ==========================================================================
  // Wait-list records: written in L3, read in L2 by replays
  // ==========================================================================
  wire [EL_PKT_W-1:0] pool_rdata;
  reg                 pool_fwd_valid;
  reg  [EL_PKT_W-1:0] pool_fwd;

  el_ram_1r1w #(
      .WIDTH(EL_PKT_W),
      .DEPTH(NODES)
  ) u_pool (
      .clk  (clk),
      .re   (replay_read),
      .raddr(replay_head),
      .rdata(pool_rdata),
      .we   (l3_valid && w_push),
      .waddr(w_push_node),
      .wdata(l3_pkt)
  );

  always @(posedge clk) begin
    pool_fwd_valid <= l3_valid && w_push && (w_push_node == replay_head);
    pool_fwd       <= l3_pkt;
  end

  wire [EL_PKT_W-1:0] replay_record = pool_fwd_valid ? pool_fwd : pool_rdata;

  // ==========================================================================
  // Table request
  // ==========================================================================
  // Request and command records are completed here from the operation, so
  // their wide fields stay out of the L2 decision.
  reg [FCF_W-1:0] l3_req_data;
  always @* begin
    l3_req_data = {FCF_W{1'b0}};
    case (w_req_source)
      EL_FCG_LOOKUP: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_LOOKUP;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {{(EL_FTQ_TAG_W - OWNER_W) {1'b0}}, w_own};
        l3_req_data[EL_FCF_KEY_LSB+:KEY_W] = l3_op[FCP_KEY_LSB+:KEY_W];
        l3_req_data[FCF_B1_LSB+:2*BUCKET_W] = l3_op[FCP_B1_LSB+:2*BUCKET_W];
        l3_req_data[FCF_FP_LSB+:FP_W] = l3_op[FCP_FP_LSB+:FP_W];
        l3_req_data[FCF_CREATE] = w_req_create;
      end
      EL_FCG_REPEAT: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_LOOKUP;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {{(EL_FTQ_TAG_W - OWNER_W) {1'b0}}, w_own};
        l3_req_data[EL_FCF_KEY_LSB+:KEY_W] = w_key;
        l3_req_data[FCF_B1_LSB+:2*BUCKET_W] = w_req_buckets;
        l3_req_data[FCF_FP_LSB+:FP_W] = w_own_fp;
        l3_req_data[FCF_CREATE] = w_req_create;
      end
      EL_FCG_WRITE: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_WRITE;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {{(EL_FTQ_TAG_W - VICTIM_W) {1'b0}}, w_vic};
        l3_req_data[FCF_FP_LSB+:FP_W] = w_vic_fp;
        l3_req_data[FCF_SLOT_LSB+:SLOT_W] = w_vic_slot;
      end
      default: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_DELETE;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {l3_set, l3_way};
        l3_req_data[FCF_FP_LSB+:FP_W] = {w_req_fp_hi, l3_set};
        l3_req_data[FCF_AGED] = w_req_create;
        l3_req_data[FCF_SLOT_LSB+:SLOT_W] = w_req_slot;
      end
    endcase
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid    <= 1'b0;
      req_valid    <= 1'b0;
      probe_rvalid <= 1'b0;
      cnt_inc      <= 3'd0;
    end else begin
      cmd_valid    <= l3_valid && w_cmd;
      req_valid    <= l3_valid && w_req;
      probe_rvalid <= l3_valid && w_probe;
      cnt_inc      <= l3_valid ? w_cnt : 3'd0;
    end
  end

  always @(posedge clk) begin
    cmd_data <= w_cmd_data;
    cmd_data[FCQ_PKT_LSB+:EL_PKT_W] <= w_cmd_pool ? replay_record : l3_pkt;
    req_data <= l3_req_data;
    probe_hit <= w_probe_hit;
  end

endmodule
