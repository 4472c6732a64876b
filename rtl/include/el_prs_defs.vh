// ============================================================================
// el_prs_defs.vh : parser constants and internal bus layouts
// ============================================================================
// Needs el_defs.vh included first.

`ifndef EL_PRS_DEFS_VH
`define EL_PRS_DEFS_VH

// ============================================================================
// Sizes
// ============================================================================
localparam integer EL_PRS_FRAMES = 8;
localparam integer EL_PRS_FRAMES_W = 4;
localparam integer EL_PRS_EXT_STAGES = 4;
localparam integer EL_PRS_INDEX_W = 8;
localparam integer EL_PRS_HOFF_W = 12;
localparam integer EL_PRS_L3OFF_W = 5;
localparam integer EL_PRS_L3END_W = 17;
localparam integer EL_PRS_ACC_W = 27;
localparam integer EL_PRS_L3_BYTES = 10;
localparam integer EL_PRS_L4_BYTES = 14;
localparam integer EL_PRS_ADDR_FIRST = 8;
localparam integer EL_PRS_ADDR_BYTES = 32;
localparam integer EL_PRS_CLASS_DELAY = 5;
localparam integer EL_PRS_CNT_W = 6;

// Offsets at or above this are past the parsed part of a frame
localparam [11:0] EL_PRS_OFF_BEYOND = 12'h800;

// Ingress beat (data, keep, last, port) and the verdict of a dropped frame
localparam integer EL_PRS_INGRESS_W = EL_AXIS_DATA_W + EL_AXIS_KEEP_W + 1 + EL_PORT_W;
localparam integer EL_PRS_VD_W = EL_PKT_ID_W + EL_VERDICT_W;
localparam integer EL_PRS_FRAMES_COUNT_W = $clog2(EL_PRS_FRAMES + 1);

// Header windows of the L3 and L4 stages, addresses of both ends
localparam integer EL_PRS_L3_W = EL_PRS_L3_BYTES * 8;
localparam integer EL_PRS_L3_LAST = EL_PRS_L3_BYTES - 1;
localparam integer EL_PRS_L4_W = EL_PRS_L4_BYTES * 8;
localparam integer EL_PRS_ADDR_W = EL_PRS_ADDR_BYTES * 8;

// 16-bit words of one beat summed by the checksum stage
localparam integer EL_PRS_CSUM_WORDS = EL_AXIS_KEEP_W / 2;

// ============================================================================
// Protocol numbers
// ============================================================================
localparam [15:0] EL_PRS_ETYPE_IP4 = 16'h0800;
localparam [15:0] EL_PRS_ETYPE_IP6 = 16'h86DD;
localparam [15:0] EL_PRS_TPID_CTAG = 16'h8100;
localparam [15:0] EL_PRS_TPID_STAG = 16'h88A8;
localparam [7:0] EL_PRS_NH_HOP = 8'd0;
localparam [7:0] EL_PRS_NH_ROUTE = 8'd43;
localparam [7:0] EL_PRS_NH_FRAG = 8'd44;
localparam [7:0] EL_PRS_NH_DEST = 8'd60;

// Routing types whose final destination is read, and where it sits
localparam [7:0] EL_PRS_RT_TYPE_MIP6 = 8'd2;
localparam [7:0] EL_PRS_RT_TYPE_SRH = 8'd4;
localparam [7:0] EL_PRS_RT_UNITS_MIN = 8'd2;
localparam [11:0] EL_PRS_RT_ADDR_OFF = 12'd8;

// L3 offset after zero, one and two VLAN tags, and the fixed IPv6 header
localparam [4:0] EL_PRS_L3OFF_NONE = 5'd14;
localparam [4:0] EL_PRS_L3OFF_ONE = 5'd18;
localparam [4:0] EL_PRS_L3OFF_TWO = 5'd22;
localparam [11:0] EL_PRS_IP6_FIXED = 12'd40;

// ============================================================================
// Beat bus (one ingress beat and its position)
// ============================================================================
localparam integer EL_PRS_BT_DATA_LSB = 0;
localparam integer EL_PRS_BT_KEEP_LSB = EL_PRS_BT_DATA_LSB + EL_AXIS_DATA_W;
localparam integer EL_PRS_BT_LAST = EL_PRS_BT_KEEP_LSB + EL_AXIS_KEEP_W;
localparam integer EL_PRS_BT_FIRST = EL_PRS_BT_LAST + 1;
localparam integer EL_PRS_BT_ERR = EL_PRS_BT_FIRST + 1;
localparam integer EL_PRS_BT_PORT_LSB = EL_PRS_BT_ERR + 1;
localparam integer EL_PRS_BT_INDEX_LSB = EL_PRS_BT_PORT_LSB + EL_PORT_W;
localparam integer EL_PRS_BT_W = EL_PRS_BT_INDEX_LSB + EL_PRS_INDEX_W;

// ============================================================================
// Header state bus (what earlier stages know after this beat)
// ============================================================================
localparam integer EL_PRS_ST_L2_DONE = 0;
localparam integer EL_PRS_ST_IP4 = 1;
localparam integer EL_PRS_ST_IP6 = 2;
localparam integer EL_PRS_ST_L3OFF_LSB = 3;
localparam integer EL_PRS_ST_LEN_LSB = EL_PRS_ST_L3OFF_LSB + EL_PRS_L3OFF_W;
localparam integer EL_PRS_ST_OVER = EL_PRS_ST_LEN_LSB + EL_LEN_W;
localparam integer EL_PRS_ST_L3_BAD = EL_PRS_ST_OVER + 1;
localparam integer EL_PRS_ST_FRAG = EL_PRS_ST_L3_BAD + 1;
localparam integer EL_PRS_ST_V4END_LSB = EL_PRS_ST_FRAG + 1;
localparam integer EL_PRS_ST_L3END_LSB = EL_PRS_ST_V4END_LSB + EL_PRS_HOFF_W;
localparam integer EL_PRS_ST_NXT_VALID = EL_PRS_ST_L3END_LSB + EL_PRS_L3END_W;
localparam integer EL_PRS_ST_NXTOFF_LSB = EL_PRS_ST_NXT_VALID + 1;
localparam integer EL_PRS_ST_NXTTYP_LSB = EL_PRS_ST_NXTOFF_LSB + EL_PRS_HOFF_W;
localparam integer EL_PRS_ST_RT_VALID = EL_PRS_ST_NXTTYP_LSB + 8;
localparam integer EL_PRS_ST_RTOFF_LSB = EL_PRS_ST_RT_VALID + 1;
localparam integer EL_PRS_ST_RT_BAD = EL_PRS_ST_RTOFF_LSB + EL_PRS_HOFF_W;
localparam integer EL_PRS_ST_W = EL_PRS_ST_RT_BAD + 1;

// ============================================================================
// Frame record (L4 stage to descriptor FIFO)
// ============================================================================
localparam integer EL_PRS_FR_SADDR_LSB = 0;
localparam integer EL_PRS_FR_DADDR_LSB = EL_PRS_FR_SADDR_LSB + 128;
localparam integer EL_PRS_FR_SPORT_LSB = EL_PRS_FR_DADDR_LSB + 128;
localparam integer EL_PRS_FR_DPORT_LSB = EL_PRS_FR_SPORT_LSB + 16;
localparam integer EL_PRS_FR_SEQ_LSB = EL_PRS_FR_DPORT_LSB + 16;
localparam integer EL_PRS_FR_ACK_LSB = EL_PRS_FR_SEQ_LSB + 32;
localparam integer EL_PRS_FR_FLAGS_LSB = EL_PRS_FR_ACK_LSB + 32;
localparam integer EL_PRS_FR_LEN_LSB = EL_PRS_FR_FLAGS_LSB + 8;
localparam integer EL_PRS_FR_PORT_LSB = EL_PRS_FR_LEN_LSB + EL_LEN_W;
localparam integer EL_PRS_FR_UDP = EL_PRS_FR_PORT_LSB + EL_PORT_W;
localparam integer EL_PRS_FR_V6 = EL_PRS_FR_UDP + 1;
localparam integer EL_PRS_FR_W = EL_PRS_FR_V6 + 1;

// ============================================================================
// Frame outcome (class and checksum result)
// ============================================================================
localparam integer EL_PRS_KIND_W = 2;
localparam [1:0] EL_PRS_KIND_FLOW = 2'd0;
localparam [1:0] EL_PRS_KIND_UNINSP = 2'd1;
localparam [1:0] EL_PRS_KIND_ERROR = 2'd2;

localparam integer EL_PRS_WHY_W = 2;
localparam [1:0] EL_PRS_WHY_NONE = 2'd0;
localparam [1:0] EL_PRS_WHY_MAC = 2'd1;
localparam [1:0] EL_PRS_WHY_MALF = 2'd2;
localparam [1:0] EL_PRS_WHY_CSUM = 2'd3;

localparam integer EL_PRS_RS_KIND_LSB = 0;
localparam integer EL_PRS_RS_WHY_LSB = EL_PRS_RS_KIND_LSB + EL_PRS_KIND_W;
localparam integer EL_PRS_RS_POFF_LSB = EL_PRS_RS_WHY_LSB + EL_PRS_WHY_W;
localparam integer EL_PRS_RS_PLEN_LSB = EL_PRS_RS_POFF_LSB + EL_OFF_W;
localparam integer EL_PRS_RS_W = EL_PRS_RS_PLEN_LSB + EL_LEN_W;

// Classification held beside the checksum result
localparam integer EL_PRS_HOLD_W = EL_PRS_KIND_W + EL_PRS_WHY_W + 2 + EL_OFF_W + EL_LEN_W;

// ============================================================================
// Counter strobes
// ============================================================================
localparam integer EL_PRS_CNT_RX = 0;
localparam integer EL_PRS_CNT_MAC = 1;
localparam integer EL_PRS_CNT_CSUM = 2;
localparam integer EL_PRS_CNT_MALF = 3;
localparam integer EL_PRS_CNT_DISCARD = 4;
localparam integer EL_PRS_CNT_UNINSP = 5;

`endif
