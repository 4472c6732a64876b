// ============================================================================
// el_pbuf_pack.v : ingress beat pairing into 256-bit words
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_pack (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      beat_valid,
    output wire                      beat_ready,
    input  wire [EL_AXIS_DATA_W-1:0] beat_data,
    input  wire [EL_AXIS_KEEP_W-1:0] beat_keep,
    input  wire                      beat_last,
    input  wire [     EL_PORT_W-1:0] beat_port,
    output wire                      word_valid,
    input  wire                      word_ready,
    output wire [     EL_WORD_W-1:0] word_data,
    output wire [    EL_BYTES_W-1:0] word_bytes,
    output wire                      word_last,
    output wire [     EL_PORT_W-1:0] word_port,
    output wire                      busy
);

  // ==========================================================================
  // Beat byte count
  // ==========================================================================
  reg     [EL_PBUF_BEAT_BYTES_W-1:0] pack_beat_bytes;
  integer                            keep_index;

  always @(*) begin
    pack_beat_bytes = {EL_PBUF_BEAT_BYTES_W{1'b0}};
    for (keep_index = 0; keep_index < EL_AXIS_KEEP_W; keep_index = keep_index + 1) begin
      pack_beat_bytes = pack_beat_bytes + {{(EL_PBUF_BEAT_BYTES_W - 1) {1'b0}}, beat_keep[keep_index]};
    end
  end

  // ==========================================================================
  // Pairing
  // ==========================================================================
  reg pack_low_valid;
  reg [EL_AXIS_DATA_W-1:0] pack_low_data;
  reg pack_out_valid;
  reg [EL_WORD_W-1:0] pack_out_data;
  reg [EL_BYTES_W-1:0] pack_out_bytes;
  reg pack_out_last;
  reg [EL_PORT_W-1:0] pack_out_port;
  reg [EL_PORT_W-1:0] pack_low_port;

  wire pack_out_free = !pack_out_valid || word_ready;
  wire pack_emit = pack_low_valid || beat_last;
  wire pack_accept = beat_valid && (!pack_emit || pack_out_free);
  wire [    EL_BYTES_W-1:0] pack_bytes = (pack_low_valid ? EL_PBUF_WORD_HALF : {EL_BYTES_W{1'b0}}) +
      {{(EL_BYTES_W - EL_PBUF_BEAT_BYTES_W) {1'b0}}, pack_beat_bytes};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_low_valid <= 1'b0;
      pack_out_valid <= 1'b0;
      pack_out_bytes <= {EL_BYTES_W{1'b0}};
      pack_out_last  <= 1'b0;
      pack_out_port  <= {EL_PORT_W{1'b0}};
      pack_low_port  <= {EL_PORT_W{1'b0}};
    end else begin
      if (pack_accept) begin
        pack_low_valid <= !pack_emit;
      end

      if (pack_accept && pack_emit) begin
        pack_out_valid <= 1'b1;
        pack_out_bytes <= pack_bytes;
        pack_out_last  <= beat_last;
        pack_out_port  <= pack_low_valid ? pack_low_port : beat_port;
      end else if (word_ready) begin
        pack_out_valid <= 1'b0;
      end

      if (pack_accept && !pack_emit) begin
        pack_low_port <= beat_port;
      end
    end
  end

  always @(posedge clk) begin
    if (pack_accept && !pack_emit) begin
      pack_low_data <= beat_data;
    end
    if (pack_accept && pack_emit) begin
      pack_out_data <= pack_low_valid ? {beat_data, pack_low_data} :
          {{EL_AXIS_DATA_W{1'b0}}, beat_data};
    end
  end

  assign beat_ready = pack_accept;
  assign word_valid = pack_out_valid;
  assign word_data  = pack_out_data;
  assign word_bytes = pack_out_bytes;
  assign word_last  = pack_out_last;
  assign word_port  = pack_out_port;
  assign busy       = pack_low_valid || pack_out_valid;

endmodule
