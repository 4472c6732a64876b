// ============================================================================
// el_fcache_records.v : wait-list records and L3 queue records
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_records (
    input wire clk,
    input wire rst_n,

    // replay read in L2
    input wire                    replay_read,
    input wire [EL_FC_NODE_W-1:0] replay_head,

    // L3 write record
    input wire                      l3_valid,
    // the kind, owner, status and slot of the operation are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      EL_FCP_W-1:0] l3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      w_push,
    input wire [  EL_FC_NODE_W-1:0] w_push_node,
    input wire                      w_cmd,
    input wire [      EL_FCQ_W-1:0] w_cmd_data,
    input wire                      w_cmd_pool,
    input wire                      w_req,
    input wire [      EL_FCG_W-1:0] w_req_source,
    input wire                      w_req_create,
    input wire [ EL_FC_FP_HI_W-1:0] w_req_fp_hi,
    input wire [     EL_SLOT_W-1:0] w_req_slot,
    input wire [ 2*EL_BUCKET_W-1:0] w_req_buckets,
    input wire [ EL_FC_OWNER_W-1:0] w_own,
    input wire [       EL_FP_W-1:0] w_own_fp,
    input wire [      EL_KEY_W-1:0] w_key,
    input wire [EL_FC_VICTIM_W-1:0] w_vic,
    input wire [       EL_FP_W-1:0] w_vic_fp,
    input wire [     EL_SLOT_W-1:0] w_vic_slot,
    input wire                      w_probe,
    input wire                      w_probe_hit,
    input wire [               2:0] w_cnt,

    // queue records
    output reg                cmd_valid,
    output reg [EL_FCQ_W-1:0] cmd_data,
    output reg                req_valid,
    output reg [EL_FCF_W-1:0] req_data,
    output reg                probe_rvalid,
    output reg                probe_hit,
    output reg [         2:0] cnt_inc
);

  wire [EL_CACHE_SET_W-1:0] l3_set = l3_op[EL_FCP_SET_LSB+:EL_CACHE_SET_W];
  wire [   EL_FC_WAY_W-1:0] l3_way = l3_op[EL_FCP_WAY_LSB+:EL_FC_WAY_W];
  wire [      EL_PKT_W-1:0] l3_pkt = l3_op[EL_FCP_PKT_LSB+:EL_PKT_W];

  // ==========================================================================
  // Wait-list records: written in L3, read in L2 by replays
  // ==========================================================================
  wire [      EL_PKT_W-1:0] pool_rdata;
  reg                       pool_fwd_valid;
  reg  [      EL_PKT_W-1:0] pool_fwd;

  el_ram_1r1w #(
      .WIDTH(EL_PKT_W),
      .DEPTH(EL_FC_NODES)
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
  reg  [EL_FCF_W-1:0] l3_req_data;
  always @* begin
    l3_req_data = {EL_FCF_W{1'b0}};
    case (w_req_source)
      EL_FCG_LOOKUP: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_LOOKUP;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {
          {(EL_FTQ_TAG_W - EL_FC_OWNER_W) {1'b0}}, w_own
        };
        l3_req_data[EL_FCF_KEY_LSB+:EL_KEY_W] = l3_op[EL_FCP_KEY_LSB+:EL_KEY_W];
        l3_req_data[EL_FCF_B1_LSB+:2*EL_BUCKET_W] = l3_op[EL_FCP_B1_LSB+:2*EL_BUCKET_W];
        l3_req_data[EL_FCF_FP_LSB+:EL_FP_W] = l3_op[EL_FCP_FP_LSB+:EL_FP_W];
        l3_req_data[EL_FCF_CREATE] = w_req_create;
      end
      EL_FCG_REPEAT: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_LOOKUP;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {
          {(EL_FTQ_TAG_W - EL_FC_OWNER_W) {1'b0}}, w_own
        };
        l3_req_data[EL_FCF_KEY_LSB+:EL_KEY_W] = w_key;
        l3_req_data[EL_FCF_B1_LSB+:2*EL_BUCKET_W] = w_req_buckets;
        l3_req_data[EL_FCF_FP_LSB+:EL_FP_W] = w_own_fp;
        l3_req_data[EL_FCF_CREATE] = w_req_create;
      end
      EL_FCG_WRITE: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_WRITE;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {
          {(EL_FTQ_TAG_W - EL_FC_VICTIM_W) {1'b0}}, w_vic
        };
        l3_req_data[EL_FCF_FP_LSB+:EL_FP_W] = w_vic_fp;
        l3_req_data[EL_FCF_SLOT_LSB+:EL_SLOT_W] = w_vic_slot;
      end
      default: begin
        l3_req_data[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W] = EL_FTQ_DELETE;
        l3_req_data[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W] = {l3_set, l3_way};
        l3_req_data[EL_FCF_FP_LSB+:EL_FP_W] = {w_req_fp_hi, l3_set};
        l3_req_data[EL_FCF_AGED] = w_req_create;
        l3_req_data[EL_FCF_SLOT_LSB+:EL_SLOT_W] = w_req_slot;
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
    cmd_data[EL_FCQ_PKT_LSB+:EL_PKT_W] <= w_cmd_pool ? replay_record : l3_pkt;
    req_data <= l3_req_data;
    probe_hit <= w_probe_hit;
  end

endmodule
