// ============================================================================
// el_rsm_rel.v : block read bursts and frame writes of a release
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_rel (
    input wire clk,
    input wire rst_n,

    // block control
    input  wire                blk_init,
    input  wire                blk_on,
    input  wire [EL_LEN_W-1:0] rel_plen,
    output wire                blk_done,
    output reg                 blk_error,
    output reg                 blk_wrote,

    // data buffer
    input  wire [EL_RSM_BUF_COUNT_W:0] buf_count,
    output wire                        buf_in_valid,
    input  wire                        buf_out_valid,
    input  wire [   EL_AXI_DATA_W-1:0] buf_out_data,
    output wire                        buf_out_ready,

    // block read bursts
    output wire                     rq_valid,
    input  wire                     rq_ready,
    output wire [EL_RSM_BEAT_W-1:0] rq_beat,
    output wire [EL_RSM_BEAT_W-1:0] rq_beats,
    input  wire                     rd_valid,
    input  wire [ EL_AXI_TAG_W-1:0] rd_tag,
    input  wire [ EL_RSM_HDR_W-1:0] rd_header,
    input  wire                     rd_error,

    // packet buffer writes and the new packet id
    output wire                   pbuf_wr_valid,
    input  wire                   pbuf_wr_ready,
    output wire [  EL_WORD_W-1:0] pbuf_wr_data,
    output wire [ EL_BYTES_W-1:0] pbuf_wr_bytes,
    output wire                   pbuf_wr_last,
    output wire [  EL_PORT_W-1:0] pbuf_wr_port,
    input  wire                   pbuf_id_valid,
    input  wire [EL_PKT_ID_W-1:0] pbuf_id,
    input  wire                   id_clear,
    output reg                    id_have,
    output reg  [EL_PKT_ID_W-1:0] id_reg,

    // segment header of the block
    output reg [EL_RSM_HDR_W-1:0] hdr
);

  localparam integer BW = EL_RSM_BEAT_W;
  localparam integer CW = EL_RSM_BUF_COUNT_W + 1;
  localparam [BW-1:0] BURST_BEATS = EL_RSM_BURST[BW-1:0];
  localparam [CW-1:0] BUF_DEPTH = EL_RSM_BUF_DEPTH[CW-1:0];
  localparam [EL_LEN_W-1:0] POFF_GUESS = EL_RSM_POFF_GUESS[EL_LEN_W-1:0];
  localparam [EL_LEN_W-1:0] MAX_HELD = EL_RSM_MAX_HELD[EL_LEN_W-1:0];

  // ==========================================================================
  // Burst and beat counts
  // ==========================================================================
  reg [BW-1:0] blk_next;
  reg [BW-1:0] blk_end;
  reg [CW-1:0] blk_open;
  reg [BW-1:0] blk_rcv;
  reg [BW-1:0] out_word;
  reg hdr_valid;
  reg hdr_bad;

  wire [BW-1:0] blk_rest = blk_end - blk_next;
  wire [BW-1:0] blk_len = (blk_rest > BURST_BEATS) ? BURST_BEATS : blk_rest;
  wire              blk_rq_valid = blk_on && (blk_next != blk_end) &&
      ((buf_count + blk_open + blk_len) <= BUF_DEPTH);
  wire blk_beat = blk_on && rd_valid && (rd_tag == EL_RSM_TAG_BLOCK);
  wire blk_hdr_beat = blk_beat && (blk_rcv == {BW{1'b0}});
  wire [EL_LEN_W-1:0] rd_frame_len = rd_header[EL_RSM_HDR_LEN_LSB+:EL_LEN_W];
  wire [    BW-1:0] rd_frame_beats = rd_frame_len[EL_LEN_W-1:5] +
      {{(BW - 1) {1'b0}}, (rd_frame_len[4:0] != 5'd0)} + 1'b1;
  // A failed header read gives no length, so the burst is not extended and
  // no frame is written; a length that no hold writes is taken the same way.
  wire rd_header_bad = rd_error || (rd_frame_len == {EL_LEN_W{1'b0}}) || (rd_frame_len > MAX_HELD);

  wire [EL_LEN_W-1:0] hdr_len = hdr[EL_RSM_HDR_LEN_LSB+:EL_LEN_W];
  wire [BW-1:0] hdr_words = hdr_len[EL_LEN_W-1:5] + {{(BW - 1) {1'b0}}, (hdr_len[4:0] != 5'd0)};
  wire out_frame = !hdr_bad && (out_word < hdr_words);
  wire out_last = (out_word == hdr_words - 1'b1);
  wire out_valid = blk_on && hdr_valid && buf_out_valid;
  wire out_pop = out_valid && (!out_frame || pbuf_wr_ready);

  // First burst sized from the payload length and a typical header length
  wire [EL_LEN_W-1:0] guess_bytes = rel_plen + POFF_GUESS;
  wire [    BW-1:0] guess_beats = guess_bytes[EL_LEN_W-1:5] +
      {{(BW - 1) {1'b0}}, (guess_bytes[4:0] != 5'd0)} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_next  <= {BW{1'b0}};
      blk_end   <= {BW{1'b0}};
      blk_open  <= {CW{1'b0}};
      blk_rcv   <= {BW{1'b0}};
      out_word  <= {BW{1'b0}};
      hdr_valid <= 1'b0;
      hdr_bad   <= 1'b0;
      blk_error <= 1'b0;
      blk_wrote <= 1'b0;
      id_have   <= 1'b0;
    end else begin
      if (blk_init) begin
        blk_next  <= {BW{1'b0}};
        blk_end   <= (guess_beats > BURST_BEATS) ? BURST_BEATS : guess_beats;
        blk_open  <= {CW{1'b0}};
        blk_rcv   <= {BW{1'b0}};
        out_word  <= {BW{1'b0}};
        hdr_valid <= 1'b0;
        hdr_bad   <= 1'b0;
        blk_error <= 1'b0;
        blk_wrote <= 1'b0;
      end else if (blk_on) begin
        blk_open <= blk_open + ((blk_rq_valid && rq_ready) ? blk_len : {CW{1'b0}}) -
            {{(CW - 1) {1'b0}}, blk_beat};
        if (blk_rq_valid && rq_ready) begin
          blk_next <= blk_next + blk_len;
        end
        if (blk_beat) begin
          blk_rcv <= blk_rcv + 1'b1;
        end
        if ((blk_beat && rd_error) || (blk_hdr_beat && rd_header_bad)) begin
          blk_error <= 1'b1;
        end
        if (blk_hdr_beat) begin
          hdr_valid <= 1'b1;
          hdr_bad   <= rd_header_bad;
          if ((rd_frame_beats > blk_end) && !rd_header_bad) begin
            blk_end <= rd_frame_beats;
          end
        end
        if (pbuf_wr_valid && pbuf_wr_ready && out_last) begin
          blk_wrote <= 1'b1;
        end
        if (out_pop) begin
          out_word <= out_word + 1'b1;
        end
      end

      if (pbuf_id_valid) begin
        id_have <= 1'b1;
      end else if (id_clear) begin
        id_have <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (blk_hdr_beat) begin
      hdr <= rd_header;
    end
    if (pbuf_id_valid) begin
      id_reg <= pbuf_id;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign blk_done = blk_on && hdr_valid && (blk_next == blk_end) &&
      (blk_open == {CW{1'b0}}) && (out_word == blk_end - 1'b1);

  assign buf_in_valid = blk_beat && !blk_hdr_beat;
  assign buf_out_ready = out_pop;

  assign rq_valid = blk_rq_valid;
  assign rq_beat = blk_next;
  assign rq_beats = blk_len;

  assign pbuf_wr_valid = out_valid && out_frame;
  assign pbuf_wr_data = buf_out_data;
  assign pbuf_wr_last = out_last;
  assign pbuf_wr_bytes = !out_last ? 6'd32 :
      ((hdr_len[4:0] == 5'd0) ? 6'd32 : {1'b0, hdr_len[4:0]});
  assign pbuf_wr_port = hdr[EL_RSM_HDR_PORT_LSB+:EL_PORT_W];

endmodule
