// ============================================================================
// el_fkey_defs.vh : flow key pipeline and hash constants
// ============================================================================
// Needs el_defs.vh included first.

`ifndef EL_FKEY_DEFS_VH
`define EL_FKEY_DEFS_VH

// ============================================================================
// Pipeline
// ============================================================================
// Hash stages, then the compare, the key build and the output stage
localparam integer EL_FK_HASH_STAGES = 6;
localparam integer EL_FK_STAGES = EL_FK_HASH_STAGES + 3;

// Flow end (address and port) compared in chunks for the canonical order
localparam integer EL_FK_END_W = 144;
localparam integer EL_FK_CHUNKS = 4;
localparam integer EL_FK_CHUNK_W = EL_FK_END_W / EL_FK_CHUNKS;

// Packet record up to its type field, carried beside the hashes
localparam integer EL_FK_REC_W = EL_PKT_PTYPE_LSB;

// Key and record delay RAM, read EL_FK_DELAY_LAG entries behind the write
localparam integer EL_FK_DELAY_W = EL_KEY_W + EL_FK_REC_W;
localparam integer EL_FK_DELAY_DEPTH = 8;
localparam integer EL_FK_DELAY_INDEX_W = 3;
localparam integer EL_FK_DELAY_LAG = EL_FK_HASH_STAGES - 1;

// ============================================================================
// Hash lanes
// ============================================================================
// Lane constants mixed into the seed: bucket lane, fingerprint low and high
localparam [31:0] EL_FK_LANE_BUCKET = 32'h00000000;
localparam [31:0] EL_FK_LANE_PRINT_LOW = 32'h71374491;
localparam [31:0] EL_FK_LANE_PRINT_HIGH = 32'hB5C0FBCF;

// Key padded to whole 32-bit words
localparam integer EL_FK_KEY_WORDS = 10;
localparam integer EL_FK_KEY_PAD = EL_FK_KEY_WORDS * 32 - EL_KEY_W;

// Node constants of the mixing tree
localparam [31:0] EL_FK_NODE0 = 32'h6A09E667;
localparam [31:0] EL_FK_NODE1 = 32'hBB67AE85;
localparam [31:0] EL_FK_NODE2 = 32'h3C6EF372;
localparam [31:0] EL_FK_NODE3 = 32'hA54FF53A;
localparam [31:0] EL_FK_NODE4 = 32'h510E527F;
localparam [31:0] EL_FK_NODE5 = 32'h9B05688C;
localparam [31:0] EL_FK_NODE6 = 32'h1F83D9AB;
localparam [31:0] EL_FK_NODE7 = 32'h5BE0CD19;

`endif
