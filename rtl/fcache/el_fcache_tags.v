// ============================================================================
// el_fcache_tags.v : tag and key RAMs with forwarded views
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_tags #(
    parameter integer OWNER_W = EL_FC_OWNER_W,
    parameter integer WAYS = EL_FC_WAYS,
    parameter integer WAY_W = EL_FC_WAY_W,
    parameter integer SET_W = EL_CACHE_SET_W,
    parameter integer FP_W = EL_FP_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer KEY_W = EL_KEY_W,
    // derived, never set by an instance
    parameter integer FP_HI_W = FP_W - SET_W,
    parameter integer SET_WORD_W = WAYS * (EL_FCT_W + 2 + (OWNER_W - EL_FC_OWNER_W) +
        (FP_HI_W - EL_FC_FP_HI_W) + (SLOT_W - EL_SLOT_W))
) (
    input wire clk,
    input wire rst_n,

    output wire init_busy,

    // reads in L1, views in L2
    input  wire                  l1_valid,
    input  wire [     SET_W-1:0] l1_set,
    input  wire [     SET_W-1:0] l2_set,
    input  wire [     KEY_W-1:0] l2_key,
    input  wire [   FP_HI_W-1:0] l2_fp_hi,
    output wire [SET_WORD_W-1:0] tag_view,
    output wire [WAYS*KEY_W-1:0] key_view,
    output reg  [      WAYS-1:0] way_key_equal,
    output reg  [      WAYS-1:0] way_fp_equal,

    // writes in L3
    input wire                  l3_valid,
    input wire [     SET_W-1:0] l3_set,
    input wire                  w_tag_we,
    input wire [SET_WORD_W-1:0] w_tag,
    input wire                  w_key_we,
    input wire [     WAY_W-1:0] w_key_way,
    input wire [     KEY_W-1:0] w_key
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer SETS = 1 << SET_W;

  // Fields move by the width difference from the include file
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;

  localparam integer FCT_FP_LSB = EL_FCT_FP_LSB + OWNER_SHIFT;
  localparam integer FCT_W = EL_FCT_W + OWNER_SHIFT + FP_HI_SHIFT + SLOT_SHIFT;
  localparam integer RANK_LSB = WAYS * FCT_W;

  // ==========================================================================
  // Tag invalidation after reset
  // ==========================================================================
  reg [SET_W:0] init_count;
  assign init_busy = !init_count[SET_W];
  // invalid ways, way n at recency rank n
  wire [SET_WORD_W-1:0] init_word;
  assign init_word[RANK_LSB-1:0] = {RANK_LSB{1'b0}};
  genvar rank_way;
  generate
    for (rank_way = 0; rank_way < WAYS; rank_way = rank_way + 1) begin : g_init_rank
      localparam integer INIT_RANK = rank_way;
      assign init_word[RANK_LSB+rank_way*2+:2] = INIT_RANK[1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {(SET_W + 1) {1'b0}};
    end else if (init_busy) begin
      init_count <= init_count + 1'b1;
    end
  end

  // ==========================================================================
  // Tag and key RAMs: read in L1, write in L3
  // ==========================================================================
  // The write addresses are flops of their own, loaded from L2, because each
  // address bit reaches 104 macro pins.
  reg  [SET_W-1:0] tag_waddr;
  reg  [SET_W-1:0] key_waddr;
  wire [  SET_W:0] init_next = init_busy ? init_count + 1'b1 : init_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_waddr <= {SET_W{1'b0}};
    end else begin
      tag_waddr <= init_next[SET_W] ? l2_set : init_next[SET_W-1:0];
    end
  end

  always @(posedge clk) begin
    key_waddr <= l2_set;
  end

  wire [SET_WORD_W-1:0] tag_rdata;

  el_ram_1r1w #(
      .WIDTH(SET_WORD_W),
      .DEPTH(SETS)
  ) u_tag (
      .clk  (clk),
      .re   (l1_valid),
      .raddr(l1_set),
      .rdata(tag_rdata),
      .we   (init_busy || (l3_valid && w_tag_we)),
      .waddr(tag_waddr),
      .wdata(init_busy ? init_word : w_tag)
  );

  wire [WAYS*KEY_W-1:0] key_rdata;
  genvar key_index;
  generate
    for (key_index = 0; key_index < WAYS; key_index = key_index + 1) begin : g_key
      el_ram_1r1w #(
          .WIDTH(KEY_W),
          .DEPTH(SETS)
      ) u_key (
          .clk  (clk),
          .re   (l1_valid),
          .raddr(l1_set),
          .rdata(key_rdata[key_index*KEY_W+:KEY_W]),
          .we   (l3_valid && w_key_we && (w_key_way == key_index)),
          .waddr(key_waddr),
          .wdata(w_key)
      );
    end
  endgenerate

  // L3 writes made while the operation was in L1
  reg                  fwd_tag_valid;
  reg [SET_WORD_W-1:0] fwd_tag;
  reg                  fwd_key_valid;
  reg [     WAY_W-1:0] fwd_key_way;
  reg [     KEY_W-1:0] fwd_key;
  reg                  l3_same_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_tag_valid <= 1'b0;
      fwd_key_valid <= 1'b0;
    end else begin
      fwd_tag_valid <= l3_valid && w_tag_we && (l3_set == l1_set);
      fwd_key_valid <= l3_valid && w_key_we && (l3_set == l1_set);
    end
  end

  // the operation in L1 meets the one now in L2 when both have moved on
  always @(posedge clk) begin
    fwd_tag     <= w_tag;
    fwd_key_way <= w_key_way;
    fwd_key     <= w_key;
    l3_same_set <= l1_set == l2_set;
  end

  // ==========================================================================
  // Forwarded views in L2
  // ==========================================================================
  wire l3_tag_same = l3_valid && w_tag_we && l3_same_set;
  wire l3_key_same = l3_valid && w_key_we && l3_same_set;
  assign tag_view = l3_tag_same ? w_tag : fwd_tag_valid ? fwd_tag : tag_rdata;

  reg [KEY_W-1:0] key_way_view[0:WAYS-1];
  genvar key_view_index;
  generate
    for (
        key_view_index = 0; key_view_index < WAYS; key_view_index = key_view_index + 1
    ) begin : g_key_view
      assign key_view[key_view_index*KEY_W+:KEY_W] = key_way_view[key_view_index];
    end
  endgenerate

  // Keys and fingerprints are compared in every source before the forwarded
  // one is chosen, which keeps the wide selects out of the compare paths.
  wire l3_key_equal = w_key == l2_key;
  wire fwd_key_equal = fwd_key == l2_key;
  integer view_index;
  always @* begin
    for (view_index = 0; view_index < WAYS; view_index = view_index + 1) begin
      if (l3_key_same && (w_key_way == view_index[WAY_W-1:0])) begin
        key_way_view[view_index]  = w_key;
        way_key_equal[view_index] = l3_key_equal;
      end else if (fwd_key_valid && (fwd_key_way == view_index[WAY_W-1:0])) begin
        key_way_view[view_index]  = fwd_key;
        way_key_equal[view_index] = fwd_key_equal;
      end else begin
        key_way_view[view_index]  = key_rdata[view_index*KEY_W+:KEY_W];
        way_key_equal[view_index] = key_rdata[view_index*KEY_W+:KEY_W] == l2_key;
      end
      if (l3_tag_same) begin
        way_fp_equal[view_index] = w_tag[view_index*FCT_W+FCT_FP_LSB+:FP_HI_W] == l2_fp_hi;
      end else if (fwd_tag_valid) begin
        way_fp_equal[view_index] = fwd_tag[view_index*FCT_W+FCT_FP_LSB+:FP_HI_W] == l2_fp_hi;
      end else begin
        way_fp_equal[view_index] = tag_rdata[view_index*FCT_W+FCT_FP_LSB+:FP_HI_W] == l2_fp_hi;
      end
    end
  end

endmodule
