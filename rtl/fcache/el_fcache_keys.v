// ============================================================================
// el_fcache_keys.v : miss-entry and victim keys with L2 compares
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_keys #(
    parameter integer MISSES = EL_FC_MISSES,
    parameter integer VICTIMS = EL_FC_VICTIMS,
    parameter integer MISS_W = EL_FC_MISS_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer SLOT_W = EL_SLOT_W,
    parameter integer KEY_W = EL_KEY_W,
    parameter integer BUCKET_W = EL_BUCKET_W,
    // derived, never set by an instance
    parameter integer MKEY_W = KEY_W + 2 * BUCKET_W,
    parameter integer VKEY_W = KEY_W + SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // reads in L1
    input wire               l1_valid,
    input wire               l1_lookup,
    input wire [ MISS_W-1:0] l1_owner,
    input wire [ MISSES-1:0] l1_miss_match,
    input wire [VICTIMS-1:0] l1_victim_match,

    // compares in L2
    input  wire [   KEY_W-1:0] l2_key,
    input  wire [  MISS_W-1:0] l2_owner,
    input  wire [  MISS_W-1:0] miss_match_index,
    input  wire [VICTIM_W-1:0] victim_match_index,
    output wire                miss_key_equal,
    output wire                victim_key_equal,
    output wire [  SLOT_W-1:0] victim_slot,
    output wire [  MKEY_W-1:0] owner_mkey,

    // writes in L3
    input wire                mkey_we,
    input wire [  MISS_W-1:0] mkey_index,
    input wire [  MKEY_W-1:0] mkey_data,
    input wire                vkey_we,
    input wire [VICTIM_W-1:0] vkey_index,
    input wire [  VKEY_W-1:0] vkey_data
);

  // ==========================================================================
  // Miss-entry keys: read in L1, written in L3
  // ==========================================================================
  reg [MISS_W-1:0] l1_mkey_index;
  integer match_index;
  always @* begin
    l1_mkey_index = l1_owner;
    if (l1_lookup) begin
      l1_mkey_index = {MISS_W{1'b0}};
      for (match_index = MISSES - 1; match_index >= 0; match_index = match_index - 1) begin
        if (l1_miss_match[match_index]) l1_mkey_index = match_index[MISS_W-1:0];
      end
    end
  end

  wire [MKEY_W-1:0] mkey_rdata;

  el_ram_1r1w #(
      .WIDTH(MKEY_W),
      .DEPTH(MISSES)
  ) u_mkey (
      .clk  (clk),
      .re   (l1_valid),
      .raddr(l1_mkey_index),
      .rdata(mkey_rdata),
      .we   (mkey_we),
      .waddr(mkey_index),
      .wdata(mkey_data)
  );

  reg              l2_mkey_valid;
  reg [MISS_W-1:0] l2_mkey_index;
  reg              prev_mkey_valid;
  reg [MISS_W-1:0] prev_mkey_index;
  reg [MKEY_W-1:0] prev_mkey;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_mkey_valid <= 1'b0;
    end else begin
      prev_mkey_valid <= mkey_we;
    end
  end

  always @(posedge clk) begin
    l2_mkey_valid   <= l1_valid;
    l2_mkey_index   <= l1_mkey_index;
    prev_mkey_index <= mkey_index;
    prev_mkey       <= mkey_data;
  end

  // ==========================================================================
  // Miss-entry key compare
  // ==========================================================================
  // Each source is compared with the lookup key before the entry's source is
  // chosen, so the 297-bit compares start at the clock edge.
  wire miss_l3_hit = mkey_we && (mkey_index == miss_match_index);
  wire miss_prev_hit = prev_mkey_valid && (prev_mkey_index == miss_match_index);
  wire miss_read_hit = l2_mkey_valid && (l2_mkey_index == miss_match_index);
  wire miss_l3_equal = mkey_data[KEY_W-1:0] == l2_key;
  wire miss_prev_equal = prev_mkey[KEY_W-1:0] == l2_key;
  wire miss_read_equal = mkey_rdata[KEY_W-1:0] == l2_key;

  assign miss_key_equal = miss_l3_hit ? miss_l3_equal :
      miss_prev_hit ? miss_prev_equal : (miss_read_hit && miss_read_equal);

  wire owner_l3_hit = mkey_we && (mkey_index == l2_owner);
  wire owner_prev_hit = prev_mkey_valid && (prev_mkey_index == l2_owner);
  assign owner_mkey = owner_l3_hit ? mkey_data : owner_prev_hit ? prev_mkey : mkey_rdata;

  // ==========================================================================
  // Victim keys and slots: read in L1, written in L3 as the victim is taken
  // ==========================================================================
  reg [VICTIM_W-1:0] l1_vkey_index;
  integer victim_scan;
  always @* begin
    l1_vkey_index = {VICTIM_W{1'b0}};
    for (victim_scan = VICTIMS - 1; victim_scan >= 0; victim_scan = victim_scan - 1) begin
      if (l1_victim_match[victim_scan]) l1_vkey_index = victim_scan[VICTIM_W-1:0];
    end
  end

  wire [  VKEY_W-1:0] vkey_rdata;
  reg                 l2_vkey_valid;
  reg  [VICTIM_W-1:0] l2_vkey_index;
  reg                 prev_vkey_valid;
  reg  [VICTIM_W-1:0] prev_vkey_index;
  reg  [  VKEY_W-1:0] prev_vkey;

  el_ram_1r1w #(
      .WIDTH(VKEY_W),
      .DEPTH(VICTIMS)
  ) u_vkey (
      .clk  (clk),
      .re   (l1_valid && l1_lookup),
      .raddr(l1_vkey_index),
      .rdata(vkey_rdata),
      .we   (vkey_we),
      .waddr(vkey_index),
      .wdata(vkey_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_vkey_valid <= 1'b0;
      l2_vkey_valid   <= 1'b0;
    end else begin
      prev_vkey_valid <= vkey_we;
      l2_vkey_valid   <= l1_valid && l1_lookup && (|l1_victim_match);
    end
  end

  always @(posedge clk) begin
    l2_vkey_index   <= l1_vkey_index;
    prev_vkey_index <= vkey_index;
    prev_vkey       <= vkey_data;
  end

  // ==========================================================================
  // Victim key compare
  // ==========================================================================
  wire victim_l3_hit = vkey_we && (vkey_index == victim_match_index);
  wire victim_prev_hit = prev_vkey_valid && (prev_vkey_index == victim_match_index);
  wire victim_read_hit = l2_vkey_valid && (l2_vkey_index == victim_match_index);
  wire victim_l3_equal = vkey_data[KEY_W-1:0] == l2_key;
  wire victim_prev_equal = prev_vkey[KEY_W-1:0] == l2_key;
  wire victim_read_equal = vkey_rdata[KEY_W-1:0] == l2_key;

  assign victim_key_equal = victim_l3_hit ? victim_l3_equal :
      victim_prev_hit ? victim_prev_equal : (victim_read_hit && victim_read_equal);

  assign victim_slot = victim_l3_hit ? vkey_data[KEY_W+:SLOT_W] :
      victim_prev_hit ? prev_vkey[KEY_W+:SLOT_W] : vkey_rdata[KEY_W+:SLOT_W];

endmodule
