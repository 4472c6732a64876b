// ============================================================================
// el_fkey.v : canonical flow key, buckets and fingerprint
// ============================================================================

`include "el_defs.vh"
`include "el_fkey_defs.vh"

module el_fkey #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    // descriptors from the parser
    input  wire                     prs_valid,
    output wire                     prs_ready,
    input  wire [EL_PRS_DESC_W-1:0] prs_desc,

    // records to the flow cache
    output wire                   fc_valid,
    input  wire                   fc_ready,
    output wire [   EL_PKT_W-1:0] fc_pkt,
    output wire [   EL_KEY_W-1:0] fc_key,
    output wire [EL_BUCKET_W-1:0] fc_bucket1,
    output wire [EL_BUCKET_W-1:0] fc_bucket2,
    output wire [    EL_FP_W-1:0] fc_fp,

    // configuration and status
    input  wire [EL_SEED_W-1:0] cfg_hash_seed,
    output wire                 idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer STAGES = EL_FK_STAGES;
  localparam [EL_BUCKET_W-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  localparam [EL_BUCKET_W-1:0] BUCKET_ONE = 1;
  localparam [EL_FK_DELAY_INDEX_W-1:0] DELAY_WRITE_START = EL_FK_DELAY_LAG[EL_FK_DELAY_INDEX_W-1:0];
  localparam [EL_FK_DELAY_INDEX_W-1:0] DELAY_STEP = 1;

  // ==========================================================================
  // Stage valids
  // ==========================================================================
  reg  [STAGES-1:0] key_valid_q;
  wire              key_advance = !key_valid_q[STAGES-1] || fc_ready;

  assign prs_ready = key_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= {STAGES{1'b0}};
    end else if (key_advance) begin
      key_valid_q <= {key_valid_q[STAGES-2:0], prs_valid};
    end
  end

  // ==========================================================================
  // End comparison
  // ==========================================================================
  wire [EL_FK_END_W-1:0] key_src_end = {
    prs_desc[EL_PRS_SADDR_LSB+:128], prs_desc[EL_PRS_SPORT_LSB+:16]
  };
  wire [EL_FK_END_W-1:0] key_dst_end = {
    prs_desc[EL_PRS_DADDR_LSB+:128], prs_desc[EL_PRS_DPORT_LSB+:16]
  };

  reg [EL_PRS_DESC_W-1:0] key_desc_s1;
  reg [EL_FK_CHUNKS-1:0] key_greater_s1;
  reg [EL_FK_CHUNKS-1:1] key_equal_s1;
  integer chunk;

  always @(posedge clk) begin
    if (key_advance) begin
      key_desc_s1 <= prs_desc;
      for (chunk = 0; chunk < EL_FK_CHUNKS; chunk = chunk + 1) begin
        key_greater_s1[chunk] <= key_src_end[chunk*EL_FK_CHUNK_W+:EL_FK_CHUNK_W] >
            key_dst_end[chunk*EL_FK_CHUNK_W+:EL_FK_CHUNK_W];
      end
      for (chunk = 1; chunk < EL_FK_CHUNKS; chunk = chunk + 1) begin
        key_equal_s1[chunk] <= key_src_end[chunk*EL_FK_CHUNK_W+:EL_FK_CHUNK_W] ==
            key_dst_end[chunk*EL_FK_CHUNK_W+:EL_FK_CHUNK_W];
      end
    end
  end

  // ==========================================================================
  // Canonical key and record
  // ==========================================================================
  // Source is the hi end when it compares greater; equal ends give dir 0
  wire key_src_hi = key_greater_s1[3] ||
      (key_equal_s1[3] && key_greater_s1[2]) ||
      (key_equal_s1[3] && key_equal_s1[2] && key_greater_s1[1]) ||
      (key_equal_s1[3] && key_equal_s1[2] && key_equal_s1[1] && key_greater_s1[0]);

  wire [127:0] key_saddr = key_desc_s1[EL_PRS_SADDR_LSB+:128];
  wire [127:0] key_daddr = key_desc_s1[EL_PRS_DADDR_LSB+:128];
  wire [15:0] key_sport = key_desc_s1[EL_PRS_SPORT_LSB+:16];
  wire [15:0] key_dport = key_desc_s1[EL_PRS_DPORT_LSB+:16];
  wire key_udp = key_desc_s1[EL_PRS_UDP_LSB];

  reg [EL_KEY_W-1:0] key_canonical;
  reg [EL_FK_REC_W-1:0] key_record;

  always @(*) begin
    key_canonical = {EL_KEY_W{1'b0}};
    key_canonical[EL_KEY_PORT_HI_LSB+:EL_KEY_PORT_HI_W] = key_src_hi ? key_sport : key_dport;
    key_canonical[EL_KEY_PORT_LO_LSB+:EL_KEY_PORT_LO_W] = key_src_hi ? key_dport : key_sport;
    key_canonical[EL_KEY_ADDR_HI_LSB+:EL_KEY_ADDR_HI_W] = key_src_hi ? key_saddr : key_daddr;
    key_canonical[EL_KEY_ADDR_LO_LSB+:EL_KEY_ADDR_LO_W] = key_src_hi ? key_daddr : key_saddr;
    key_canonical[EL_KEY_PROTO_LSB+:EL_KEY_PROTO_W] = key_udp ? EL_PROTO_UDP : EL_PROTO_TCP;
    key_canonical[EL_KEY_V6_LSB] = key_desc_s1[EL_PRS_V6_LSB];

    key_record = {EL_FK_REC_W{1'b0}};
    key_record[EL_PKT_ID_LSB+:EL_PKT_ID_W] = key_desc_s1[EL_PRS_PKT_ID_LSB+:EL_PKT_ID_W];
    key_record[EL_PKT_LEN_LSB+:EL_LEN_W] = key_desc_s1[EL_PRS_LEN_LSB+:EL_LEN_W];
    key_record[EL_PKT_PORT_LSB+:EL_PORT_W] = key_desc_s1[EL_PRS_PORT_LSB+:EL_PORT_W];
    key_record[EL_PKT_UDP_LSB] = key_udp;
    key_record[EL_PKT_DIR_LSB] = key_src_hi;
    key_record[EL_PKT_POFF_LSB+:EL_OFF_W] = key_desc_s1[EL_PRS_POFF_LSB+:EL_OFF_W];
    key_record[EL_PKT_PLEN_LSB+:EL_LEN_W] = key_desc_s1[EL_PRS_PLEN_LSB+:EL_LEN_W];
    key_record[EL_PKT_SEQ_LSB+:32] = key_desc_s1[EL_PRS_SEQ_LSB+:32];
    key_record[EL_PKT_ACK_LSB+:32] = key_desc_s1[EL_PRS_ACK_LSB+:32];
    key_record[EL_PKT_FLAGS_LSB+:8] = key_desc_s1[EL_PRS_FLAGS_LSB+:8];
  end

  // ==========================================================================
  // Key stage
  // ==========================================================================
  reg [EL_KEY_W-1:0] key_key_s2;
  reg [EL_FK_REC_W-1:0] key_record_s2;

  always @(posedge clk) begin
    if (key_advance) begin
      key_key_s2    <= key_canonical;
      key_record_s2 <= key_record;
    end
  end

  // ==========================================================================
  // Key and record delay RAM
  // ==========================================================================
  // Both indexes step on every advance, bubbles included, so the read index
  // trails the write by EL_FK_DELAY_LAG and the entry leaves the RAM with
  // its hash.
  reg [EL_FK_DELAY_INDEX_W-1:0] key_write_index;
  reg [EL_FK_DELAY_INDEX_W-1:0] key_read_index;
  wire [EL_FK_DELAY_W-1:0] key_delay_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_write_index <= DELAY_WRITE_START;
      key_read_index  <= {EL_FK_DELAY_INDEX_W{1'b0}};
    end else if (key_advance) begin
      key_write_index <= key_write_index + DELAY_STEP;
      key_read_index  <= key_read_index + DELAY_STEP;
    end
  end

  el_ram_1r1w #(
      .WIDTH(EL_FK_DELAY_W),
      .DEPTH(EL_FK_DELAY_DEPTH)
  ) u_delay (
      .clk  (clk),
      .re   (key_advance && key_valid_q[EL_FK_HASH_STAGES]),
      .raddr(key_read_index),
      .rdata(key_delay_out),
      .we   (key_advance && key_valid_q[1]),
      .waddr(key_write_index),
      .wdata({key_key_s2, key_record_s2})
  );

  // ==========================================================================
  // Hash lanes
  // ==========================================================================
  wire [31:0] key_hash_low;

  // Buckets use at most 23 bits and the fingerprint 48 of the 96 lane bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] key_hash_bucket;
  wire [31:0] key_hash_high;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fkey_lane #(
      .LANE_CONST(EL_FK_LANE_BUCKET)
  ) u_lane_bucket (
      .clk    (clk),
      .advance(key_advance),
      .in_key (key_key_s2),
      .seed   (cfg_hash_seed[31:0]),
      .hash   (key_hash_bucket)
  );

  el_fkey_lane #(
      .LANE_CONST(EL_FK_LANE_PRINT_LOW)
  ) u_lane_print_low (
      .clk    (clk),
      .advance(key_advance),
      .in_key (key_key_s2),
      .seed   (cfg_hash_seed[63:32]),
      .hash   (key_hash_low)
  );

  el_fkey_lane #(
      .LANE_CONST(EL_FK_LANE_PRINT_HIGH)
  ) u_lane_print_high (
      .clk    (clk),
      .advance(key_advance),
      .in_key (key_key_s2),
      .seed   (cfg_hash_seed[63:32]),
      .hash   (key_hash_high)
  );

  // ==========================================================================
  // Buckets and fingerprint
  // ==========================================================================
  wire [EL_FP_W-1:0] key_print = {key_hash_high[15:0], key_hash_low};
  wire [EL_BUCKET_W-1:0] key_bucket1 = key_hash_bucket[EL_BUCKET_W-1:0] & BUCKET_MASK;
  wire [EL_BUCKET_W-1:0] key_fold = key_print[EL_BUCKET_W-1:0] ^ key_print[24+:EL_BUCKET_W];
  wire [EL_BUCKET_W-1:0] key_step_raw = key_fold & BUCKET_MASK;
  wire [EL_BUCKET_W-1:0] key_step = (key_step_raw == {EL_BUCKET_W{1'b0}}) ? BUCKET_ONE :
      key_step_raw;

  reg [EL_KEY_W-1:0] key_key_out;
  reg [EL_FK_REC_W-1:0] key_record_out;
  reg [EL_BUCKET_W-1:0] key_bucket1_out;
  reg [EL_BUCKET_W-1:0] key_bucket2_out;
  reg [EL_FP_W-1:0] key_print_out;

  always @(posedge clk) begin
    if (key_advance) begin
      key_key_out     <= key_delay_out[EL_FK_REC_W+:EL_KEY_W];
      key_record_out  <= key_delay_out[EL_FK_REC_W-1:0];
      key_bucket1_out <= key_bucket1;
      key_bucket2_out <= key_bucket1 ^ key_step;
      key_print_out   <= key_print;
    end
  end

  assign fc_valid   = key_valid_q[STAGES-1];
  assign fc_pkt     = {{EL_AUX_W{1'b0}}, EL_PTYPE_PKT, key_record_out};
  assign fc_key     = key_key_out;
  assign fc_bucket1 = key_bucket1_out;
  assign fc_bucket2 = key_bucket2_out;
  assign fc_fp      = key_print_out;
  assign idle       = (key_valid_q == {STAGES{1'b0}});

endmodule
