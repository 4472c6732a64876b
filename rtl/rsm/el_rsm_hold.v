// ============================================================================
// el_rsm_hold.v : frame reads and block write bursts of a hold
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_hold (
    input wire clk,
    input wire rst_n,

    // copy and frame-store load control
    input  wire                   copy_start,
    input  wire                   copy_init,
    input  wire                   load_on,
    input  wire [EL_PKT_ID_W-1:0] cmd_id,
    input  wire [   EL_LEN_W-1:0] cmd_len,
    output wire                   copy_on,
    output reg                    copy_fin,
    output reg                    hdr_pushed,
    output wire                   load_done,

    // data buffer
    input wire [EL_RSM_BUF_COUNT_W:0] buf_count,
    input wire                        buf_in_ready,
    input wire                        buf_out_valid,

    // packet buffer reads
    output wire                    pbuf_rd_valid,
    input  wire                    pbuf_rd_ready,
    output wire [   EL_CELL_W-1:0] pbuf_rd_cell,
    output wire                    pbuf_rd_word,
    output wire [EL_PRD_TAG_W-1:0] pbuf_rd_tag,
    input  wire                    pbuf_rsp_valid,
    input  wire [   EL_CELL_W-1:0] pbuf_rsp_next,
    input  wire [EL_PRD_TAG_W-1:0] pbuf_rsp_tag,

    // block write bursts
    output wire                     wq_valid,
    input  wire                     wq_ready,
    output wire [EL_RSM_BEAT_W-1:0] wq_beat,
    output wire [EL_RSM_BEAT_W-1:0] wq_beats,
    input  wire                     w_ready,
    output wire                     w_valid,
    output wire                     w_fire
);

  localparam integer BW = EL_RSM_BEAT_W;
  localparam integer CW = EL_RSM_BUF_COUNT_W + 1;
  localparam [BW-1:0] BURST_BEATS = EL_RSM_BURST[BW-1:0];
  localparam [CW-1:0] BUF_DEPTH = EL_RSM_BUF_DEPTH[CW-1:0];

  // ==========================================================================
  // Copy state
  // ==========================================================================
  reg [BW-1:0] frame_words;
  reg [BW-1:0] rd_word;
  reg [EL_CELL_W-1:0] rd_cell;
  reg rd_known;
  reg [EL_CELL_W-1:0] next_cell;
  reg next_known;
  reg [CW-1:0] rd_open;
  reg [BW-1:0] wr_beat;
  reg [BW-1:0] wr_burst;
  reg [BW-1:0] wr_rest;
  reg [BW-1:0] wr_len;
  reg wr_busy;
  reg [EL_AXI_LEN_W-1:0] wr_left;
  reg copy_run;

  // The beats left and the next burst length are kept in flops, because the
  // burst valid feeds the write pick and the pending-write checks of all
  // engines in the same cycle.
  wire [BW-1:0] frame_words_next =
      cmd_len[EL_LEN_W-1:5] + {{(BW - 1) {1'b0}}, (cmd_len[4:0] != 5'd0)};
  wire [BW-1:0] hold_beats_next = frame_words_next + 1'b1;
  wire [BW-1:0] wr_rest_next = wr_rest - wr_burst;

  wire pb_on = copy_on || load_on;
  // A load writes the frame store, which always has room
  wire           copy_rd_valid = pb_on && (hdr_pushed || load_on) && (rd_word != frame_words) &&
      rd_known && (load_on || ((buf_count + rd_open) < BUF_DEPTH));
  wire rd_fire = copy_rd_valid && pbuf_rd_ready;
  wire rsp_word0 = pbuf_rsp_valid && (pbuf_rsp_tag == {EL_PRD_TAG_W{1'b0}});
  wire copy_wq_valid = copy_on && !wr_busy && (wr_rest != {BW{1'b0}}) && (buf_count >= wr_len);
  wire copy_w_fire = copy_on && wr_busy && buf_out_valid && w_ready;
  wire copy_end = copy_on && !wr_busy && (wr_rest == {BW{1'b0}});

  assign copy_on   = copy_run;
  assign load_done = load_on && (rd_word == frame_words) && (rd_open == {CW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_run <= 1'b0;
      copy_fin <= 1'b0;
    end else if (copy_start) begin
      copy_run <= 1'b1;
      copy_fin <= 1'b0;
    end else if (copy_end) begin
      copy_run <= 1'b0;
      copy_fin <= 1'b1;
    end
  end

  // ==========================================================================
  // Frame reads and write bursts
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_pushed <= 1'b0;
      rd_word    <= {BW{1'b0}};
      rd_known   <= 1'b0;
      next_known <= 1'b0;
      rd_open    <= {CW{1'b0}};
      wr_beat    <= {BW{1'b0}};
      wr_burst   <= {BW{1'b0}};
      wr_rest    <= {BW{1'b0}};
      wr_len     <= {BW{1'b0}};
      wr_busy    <= 1'b0;
      wr_left    <= {EL_AXI_LEN_W{1'b0}};
    end else if (copy_init) begin
      hdr_pushed <= 1'b0;
      rd_word    <= {BW{1'b0}};
      rd_known   <= 1'b1;
      next_known <= 1'b0;
      rd_open    <= {CW{1'b0}};
      wr_beat    <= {BW{1'b0}};
      wr_rest    <= hold_beats_next;
      wr_len     <= (hold_beats_next > BURST_BEATS) ? BURST_BEATS : hold_beats_next;
      wr_busy    <= 1'b0;
    end else if (pb_on) begin
      hdr_pushed <= hdr_pushed || (copy_on && buf_in_ready);
      rd_open <= rd_open + {{(CW - 1) {1'b0}}, rd_fire} - {{(CW - 1) {1'b0}}, pbuf_rsp_valid};
      if (rd_fire) begin
        rd_word <= rd_word + 1'b1;
      end

      // cell chain walk: the next cell comes with word 0 of each cell
      if (rd_fire && rd_word[0]) begin
        if (!next_known && !rsp_word0) begin
          rd_known <= 1'b0;
        end
        next_known <= 1'b0;
      end else if (rsp_word0 && !rd_known) begin
        rd_known <= 1'b1;
      end else if (rsp_word0) begin
        next_known <= 1'b1;
      end

      if (copy_wq_valid && wq_ready) begin
        wr_busy  <= 1'b1;
        wr_burst <= wr_len;
        wr_left  <= {1'b0, wr_len} - 1'b1;
      end else if (copy_w_fire) begin
        wr_left <= wr_left - 1'b1;
        if (wr_left == {EL_AXI_LEN_W{1'b0}}) begin
          wr_busy <= 1'b0;
          wr_beat <= wr_beat + wr_burst;
          wr_rest <= wr_rest_next;
          wr_len  <= (wr_rest_next > BURST_BEATS) ? BURST_BEATS : wr_rest_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (copy_init) begin
      rd_cell <= cmd_id;
    end else if (pb_on) begin
      if (rd_fire && rd_word[0]) begin
        rd_cell <= next_known ? next_cell : pbuf_rsp_next;
      end else if (rsp_word0 && !rd_known) begin
        rd_cell <= pbuf_rsp_next;
      end
      if (rsp_word0) begin
        next_cell <= pbuf_rsp_next;
      end
    end
    if (copy_init) begin
      frame_words <= frame_words_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pbuf_rd_valid = copy_rd_valid;
  assign pbuf_rd_cell  = rd_cell;
  assign pbuf_rd_word  = rd_word[0];
  assign pbuf_rd_tag   = {{(EL_PRD_TAG_W - 1) {1'b0}}, rd_word[0]};

  assign wq_valid      = copy_wq_valid;
  assign wq_beat       = wr_beat;
  assign wq_beats      = wr_len;
  assign w_valid       = copy_on && wr_busy && buf_out_valid;
  assign w_fire        = copy_w_fire;

endmodule
