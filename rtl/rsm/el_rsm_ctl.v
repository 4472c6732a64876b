// ============================================================================
// el_rsm_ctl.v : reassembly command engine and block copies
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"
// Only the record aux bits shared with el_tcp are used
/* verilator lint_off UNUSEDPARAM */
`include "el_tcp_defs.vh"
/* verilator lint_on UNUSEDPARAM */

module el_rsm_ctl (
    input wire clk,
    input wire rst_n,

    input wire                     store_ready,
    input wire [EL_AXI_ADDR_W-1:0] cfg_list_base,
    input wire [EL_AXI_ADDR_W-1:0] cfg_block_base,

    // commands from el_tcp
    input  wire                 tcp_valid,
    output wire                 tcp_ready,
    input  wire [EL_RSOP_W-1:0] tcp_op,
    input  wire [ EL_PKT_W-1:0] tcp_pkt,
    input  wire [EL_FLOW_W-1:0] tcp_flow,
    input  wire [EL_SLOT_W-1:0] tcp_slot,
    input  wire [         31:0] tcp_seq,

    // re-injection and pins
    output wire                 fc_valid,
    input  wire                 fc_ready,
    output reg  [ EL_PKT_W-1:0] fc_pkt,
    output wire [EL_FLOW_W-1:0] fc_flow,
    output wire                 fc_op_valid,
    input  wire                 fc_op_ready,
    output wire [EL_FCOP_W-1:0] fc_op,
    output wire [EL_FLOW_W-1:0] fc_op_flow,

    // packet buffer
    output wire                    pbuf_rd_valid,
    input  wire                    pbuf_rd_ready,
    output wire [   EL_CELL_W-1:0] pbuf_rd_cell,
    output wire                    pbuf_rd_word,
    output wire [EL_PRD_TAG_W-1:0] pbuf_rd_tag,
    input  wire                    pbuf_rsp_valid,
    input  wire [   EL_WORD_W-1:0] pbuf_rsp_data,
    input  wire [   EL_CELL_W-1:0] pbuf_rsp_next,
    input  wire [EL_PRD_TAG_W-1:0] pbuf_rsp_tag,
    output wire                    pbuf_wr_valid,
    input  wire                    pbuf_wr_ready,
    output wire [   EL_WORD_W-1:0] pbuf_wr_data,
    output wire [  EL_BYTES_W-1:0] pbuf_wr_bytes,
    output wire                    pbuf_wr_last,
    output wire [   EL_PORT_W-1:0] pbuf_wr_port,
    input  wire                    pbuf_id_valid,
    input  wire [ EL_PKT_ID_W-1:0] pbuf_id,
    output wire                    pbuf_vd_valid,
    input  wire                    pbuf_vd_ready,
    output wire [ EL_PKT_ID_W-1:0] pbuf_vd_pkt,

    // free blocks
    input  wire                          alloc_valid,
    output wire                          alloc_ready,
    input  wire [EL_RSM_ENT_BLOCK_W-1:0] alloc_block,
    input  wire                          pool_empty,
    output wire                          put_valid,
    input  wire                          put_ready,
    output wire [EL_RSM_ENT_BLOCK_W-1:0] put_block,

    // DRAM requests
    output wire                     wq_valid,
    input  wire                     wq_ready,
    output wire [EL_AXI_ADDR_W-1:0] wq_addr,
    output wire [ EL_AXI_LEN_W-1:0] wq_len,
    output wire                     w_valid,
    input  wire                     w_ready,
    output wire [EL_AXI_DATA_W-1:0] w_data,
    output wire                     rq_valid,
    input  wire                     rq_ready,
    output wire [EL_AXI_ADDR_W-1:0] rq_addr,
    output wire [ EL_AXI_LEN_W-1:0] rq_len,
    output wire [ EL_AXI_TAG_W-1:0] rq_tag,
    input  wire                     rd_valid,
    input  wire [ EL_AXI_TAG_W-1:0] rd_tag,
    input  wire [EL_AXI_DATA_W-1:0] rd_data,
    input  wire                     rd_last,

    output reg  [2:0] cnt_inc,
    output wire       idle
);

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_LIST_REQ = 5'd1;
  localparam [4:0] S_LIST_RD = 5'd2;
  localparam [4:0] S_EVAL = 5'd3;
  localparam [4:0] S_DECIDE = 5'd4;
  localparam [4:0] S_ALLOC = 5'd5;
  localparam [4:0] S_COPY = 5'd6;
  localparam [4:0] S_VD = 5'd7;
  localparam [4:0] S_NAK = 5'd8;
  localparam [4:0] S_SCAN = 5'd9;
  localparam [4:0] S_PUT = 5'd10;
  localparam [4:0] S_LIST_AW = 5'd11;
  localparam [4:0] S_LIST_W = 5'd12;
  localparam [4:0] S_PIN = 5'd13;
  localparam [4:0] S_BLK_INIT = 5'd14;
  localparam [4:0] S_BLK = 5'd15;
  localparam [4:0] S_ID = 5'd16;
  localparam [4:0] S_FC = 5'd17;
  localparam [4:0] S_BLK_PUT = 5'd18;
  localparam [4:0] S_UNPIN = 5'd19;
  localparam [4:0] S_SCAN_GO = 5'd20;
  localparam [4:0] S_LOAD_INIT = 5'd21;
  localparam [4:0] S_LOAD = 5'd22;
  localparam [4:0] S_CMP_NEXT = 5'd23;
  localparam [4:0] S_CMP_WAIT = 5'd24;
  localparam [4:0] S_CMP_END = 5'd25;
  localparam [4:0] S_ANS = 5'd26;
  localparam [4:0] S_VOID = 5'd27;
  localparam [4:0] S_DROP = 5'd28;

  // Counter strobes
  localparam integer CNT_HELD = 0;
  localparam integer CNT_REFUSED = 1;
  localparam integer CNT_RELEASED = 2;

  localparam integer BW = EL_RSM_BEAT_W;
  localparam integer CW = EL_RSM_BUF_COUNT_W + 1;
  localparam [BW-1:0] BURST_BEATS = EL_RSM_BURST[BW-1:0];
  localparam [CW-1:0] BUF_DEPTH = EL_RSM_BUF_DEPTH[CW-1:0];
  localparam [EL_LEN_W-1:0] MAX_HELD = EL_RSM_MAX_HELD[EL_LEN_W-1:0];
  localparam [EL_LEN_W-1:0] POFF_GUESS = EL_RSM_POFF_GUESS[EL_LEN_W-1:0];
  localparam integer HDR_W = EL_RSM_HDR_W;

  reg [4:0] state;

  // ==========================================================================
  // Command
  // ==========================================================================
  reg [EL_RSOP_W-1:0] cmd_op;
  reg [EL_PKT_W-1:0] cmd_pkt;
  reg [EL_FLOW_W-1:0] cmd_flow;
  reg [31:0] cmd_seq;
  reg [EL_AXI_ADDR_W-1:0] list_addr;
  reg cmd_compare;
  reg cmd_fresh;
  reg refuse;
  reg conflict;
  reg stored;
  reg early;

  wire cmd_hold = (cmd_op == EL_RSOP_HOLD);
  wire cmd_keep = cmd_hold && cmd_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEEP];
  wire cmd_check = cmd_hold || cmd_compare;
  wire cmd_dir = cmd_pkt[EL_PKT_DIR_LSB];
  wire [EL_LEN_W-1:0] cmd_len = cmd_pkt[EL_PKT_LEN_LSB+:EL_LEN_W];
  wire [EL_LEN_W-1:0] cmd_plen = cmd_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W];
  // A kept conflicting segment ends where a later held segment begins, so
  // the held bytes win at release; its FIN, if any, is not kept with it.
  wire list_trim_any;
  wire [EL_LEN_W-1:0] list_trim_plen;
  wire store_trim = conflict && list_trim_any;
  wire [EL_LEN_W-1:0] store_plen = store_trim ? list_trim_plen : cmd_plen;
  reg [7:0] store_flags;
  always @* begin
    store_flags = cmd_pkt[EL_PKT_FLAGS_LSB+:8];
    if (store_trim) begin
      store_flags[EL_TCPF_FIN] = 1'b0;
    end
  end
  wire [EL_PKT_ID_W-1:0] cmd_id = cmd_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W];
  wire [EL_AUX_COUNT_W-1:0] tcp_count = tcp_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W];
  wire tcp_compare = (tcp_op == EL_RSOP_RELEASE) && tcp_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE];
  // A flow that holds nothing may have a list record never written
  wire tcp_fresh = (tcp_op == EL_RSOP_HOLD) && (tcp_count == {EL_AUX_COUNT_W{1'b0}}) &&
      !tcp_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_OTHER];
  wire tcp_fire = tcp_valid && tcp_ready;

  // ==========================================================================
  // Segment list
  // ==========================================================================
  wire list_beat_fire = (state == S_LIST_RD) && rd_valid && (rd_tag == EL_RSM_TAG_LIST);
  reg list_beat;
  reg [EL_RSM_ENT_BLOCK_W-1:0] cur_block;

  wire list_full;
  wire list_all_held;
  wire ovl_any;
  wire [EL_RSM_ENT_BLOCK_W-1:0] ovl_block;
  wire [31:0] ovl_seq;
  wire [EL_LEN_W-1:0] ovl_plen;
  wire [EL_AUX_COUNT_W-1:0] list_count;
  wire [31:0] list_low;
  wire scan_busy;
  wire rel_any;
  wire rel_last;
  wire [EL_RSM_ENT_BLOCK_W-1:0] rel_block;
  wire [EL_LEN_W-1:0] rel_plen;
  wire [EL_RSM_LIST_W-1:0] list_out;
  wire scan_start = (state == S_SCAN_GO);
  wire                          rel_clear = ((state == S_PUT) && put_ready && rel_any) ||
      ((state == S_BLK_PUT) && put_ready);

  wire cmp_busy;
  wire cmp_differ;
  wire ovl_clear;

  el_rsm_list u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_valid  (list_beat_fire),
      .load_beat   (list_beat),
      .load_data   (rd_data),
      .clear       (tcp_fire && tcp_fresh),
      .cmd_dir     (cmd_dir),
      .cmd_seq     (cmd_seq),
      .cmd_plen    (cmd_plen),
      .cmd_take    (!cmd_check),
      .cmd_all     ((cmd_op == EL_RSOP_SKIP) || (cmd_op == EL_RSOP_FREE)),
      .insert_block(cur_block),
      .insert_plen (store_plen),
      .eval        (state == S_EVAL),
      .full        (list_full),
      .all_held    (list_all_held),
      .dir_count   (list_count),
      .dir_low     (list_low),
      .trim_any    (list_trim_any),
      .trim_plen   (list_trim_plen),
      .ovl_any     (ovl_any),
      .ovl_block   (ovl_block),
      .ovl_seq     (ovl_seq),
      .ovl_plen    (ovl_plen),
      .ovl_clear   (ovl_clear),
      .scan_start  (scan_start),
      .scan_busy   (scan_busy),
      .rel_any     (rel_any),
      .rel_last    (rel_last),
      .rel_block   (rel_block),
      .rel_plen    (rel_plen),
      .rel_clear   (rel_clear),
      .out_insert  (cmd_hold && stored),
      .out_record  (list_out)
  );

  // ==========================================================================
  // Data buffer between the packet buffer and DRAM
  // ==========================================================================
  wire                     buf_in_valid;
  wire                     buf_in_ready;
  wire [EL_AXI_DATA_W-1:0] buf_in_data;
  wire                     buf_out_valid;
  wire                     buf_out_ready;
  wire [EL_AXI_DATA_W-1:0] buf_out_data;
  wire [           CW-2:0] buf_count_raw;
  wire [           CW-1:0] buf_count = {1'b0, buf_count_raw};

  el_fifo_sram #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(EL_RSM_BUF_DEPTH)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_in_valid),
      .in_ready (buf_in_ready),
      .in_data  (buf_in_data),
      .out_valid(buf_out_valid),
      .out_ready(buf_out_ready),
      .out_data (buf_out_data),
      .count    (buf_count_raw)
  );

  // ==========================================================================
  // Hold copy: packet buffer to block
  // ==========================================================================
  reg [BW-1:0] frame_words;
  reg hdr_pushed;
  reg [BW-1:0] rd_word;
  reg [EL_CELL_W-1:0] rd_cell;
  reg rd_known;
  reg [EL_CELL_W-1:0] next_cell;
  reg next_known;
  reg [CW-1:0] rd_open;
  reg [BW-1:0] wr_beat;
  reg [BW-1:0] wr_burst;
  reg wr_busy;
  reg [EL_AXI_LEN_W-1:0] wr_left;

  reg copy_run;
  reg copy_fin;

  wire [BW-1:0] hold_beats = frame_words + 1'b1;
  wire [BW-1:0] wr_rest = hold_beats - wr_beat;
  wire [BW-1:0] wr_len = (wr_rest > BURST_BEATS) ? BURST_BEATS : wr_rest;

  // Early copy
  // A hold takes its block and copies the frame while its list record is
  // read. The decision then keeps the copy, or waits for its end and returns
  // the block when the hold is refused or overlaps held bytes.
  wire early_state = (state == S_LIST_REQ) || (state == S_LIST_RD) || (state == S_SCAN_GO) ||
      (state == S_SCAN);
  wire early_take = early_state && cmd_hold && !early && !copy_run && alloc_valid &&
      (cmd_len <= MAX_HELD);
  wire copy_start = ((state == S_ALLOC) && alloc_valid) || early_take;
  wire copy_init = (state == S_ALLOC) || (state == S_LOAD_INIT) || early_take;
  wire copy_on = copy_run;
  wire load_on = (state == S_LOAD);
  wire pb_on = copy_on || load_on;
  // A load writes the frame store, which always has room
  wire           copy_rd_valid = pb_on && (hdr_pushed || load_on) && (rd_word != frame_words) &&
      rd_known && (load_on || ((buf_count + rd_open) < BUF_DEPTH));
  wire load_done = load_on && (rd_word == frame_words) && (rd_open == {CW{1'b0}});
  wire rd_fire = copy_rd_valid && pbuf_rd_ready;
  wire rsp_word0 = pbuf_rsp_valid && (pbuf_rsp_tag == {EL_PRD_TAG_W{1'b0}});
  wire copy_wq_valid = copy_on && !wr_busy && (wr_beat != hold_beats) && (buf_count >= wr_len);
  wire copy_w_fire = copy_on && wr_busy && buf_out_valid && w_ready;
  wire copy_end = copy_on && !wr_busy && (wr_beat == hold_beats);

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

  wire [HDR_W-1:0] hold_header = {
    cmd_pkt[EL_PKT_ACK_LSB+:32],
    cmd_pkt[EL_PKT_PORT_LSB+:EL_PORT_W],
    cmd_dir,
    store_flags,
    store_plen,
    cmd_pkt[EL_PKT_POFF_LSB+:EL_OFF_W],
    cmd_len,
    cmd_seq
  };

  wire [EL_RSM_ENT_BLOCK_W-1:0] addr_block = (state == S_BLK_INIT) ? rel_block : cur_block;
  // BLOCK_BASE is 4 KiB aligned, so only the granule bits are added
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_base = ^cfg_block_base[EL_RSM_GRANULE_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EL_RSM_GRANULE_W-1:0] block_granule_next =
      cfg_block_base[EL_AXI_ADDR_W-1:EL_RSM_GRANULE_LSB] +
      {{(EL_RSM_GRANULE_W - EL_RSM_ENT_BLOCK_W) {1'b0}}, addr_block};
  reg [EL_RSM_GRANULE_W-1:0] block_granule;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_pushed <= 1'b0;
      rd_word    <= {BW{1'b0}};
      rd_known   <= 1'b0;
      next_known <= 1'b0;
      rd_open    <= {CW{1'b0}};
      wr_beat    <= {BW{1'b0}};
      wr_burst   <= {BW{1'b0}};
      wr_busy    <= 1'b0;
      wr_left    <= {EL_AXI_LEN_W{1'b0}};
    end else if (copy_init) begin
      hdr_pushed <= 1'b0;
      rd_word    <= {BW{1'b0}};
      rd_known   <= 1'b1;
      next_known <= 1'b0;
      rd_open    <= {CW{1'b0}};
      wr_beat    <= {BW{1'b0}};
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
  end

  assign pbuf_rd_valid = copy_rd_valid;
  assign pbuf_rd_cell  = rd_cell;
  assign pbuf_rd_word  = rd_word[0];
  assign pbuf_rd_tag   = {{(EL_PRD_TAG_W - 1) {1'b0}}, rd_word[0]};

  // ==========================================================================
  // Release copy: block to packet buffer
  // ==========================================================================
  reg [BW-1:0] blk_next;
  reg [BW-1:0] blk_end;
  reg [CW-1:0] blk_open;
  reg [BW-1:0] blk_rcv;
  reg [BW-1:0] out_word;
  reg hdr_valid;
  reg [HDR_W-1:0] hdr;
  reg id_have;
  reg [EL_PKT_ID_W-1:0] id_reg;

  wire blk_on = (state == S_BLK);
  wire [BW-1:0] blk_rest = blk_end - blk_next;
  wire [BW-1:0] blk_len = (blk_rest > BURST_BEATS) ? BURST_BEATS : blk_rest;
  wire              blk_rq_valid = blk_on && (blk_next != blk_end) &&
      ((buf_count + blk_open + blk_len) <= BUF_DEPTH);
  wire blk_beat = blk_on && rd_valid && (rd_tag == EL_RSM_TAG_BLOCK);
  wire blk_hdr_beat = blk_beat && (blk_rcv == {BW{1'b0}});
  wire [EL_LEN_W-1:0] rd_frame_len = rd_data[EL_RSM_HDR_LEN_LSB+:EL_LEN_W];
  wire [    BW-1:0] rd_frame_beats = rd_frame_len[EL_LEN_W-1:5] +
      {{(BW - 1) {1'b0}}, (rd_frame_len[4:0] != 5'd0)} + 1'b1;

  wire [EL_LEN_W-1:0] hdr_len = hdr[EL_RSM_HDR_LEN_LSB+:EL_LEN_W];
  wire [BW-1:0] hdr_words = hdr_len[EL_LEN_W-1:5] + {{(BW - 1) {1'b0}}, (hdr_len[4:0] != 5'd0)};
  wire out_frame = (out_word < hdr_words);
  wire out_last = (out_word == hdr_words - 1'b1);
  wire out_valid = blk_on && hdr_valid && buf_out_valid;
  wire out_pop = out_valid && (!out_frame || pbuf_wr_ready);
  wire              blk_done = blk_on && hdr_valid && (blk_next == blk_end) &&
      (blk_open == {CW{1'b0}}) && (out_word == blk_end - 1'b1);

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
      id_have   <= 1'b0;
    end else begin
      if (state == S_BLK_INIT) begin
        blk_next  <= {BW{1'b0}};
        blk_end   <= (guess_beats > BURST_BEATS) ? BURST_BEATS : guess_beats;
        blk_open  <= {CW{1'b0}};
        blk_rcv   <= {BW{1'b0}};
        out_word  <= {BW{1'b0}};
        hdr_valid <= 1'b0;
      end else if (blk_on) begin
        blk_open <= blk_open + ((blk_rq_valid && rq_ready) ? blk_len : {CW{1'b0}}) -
            {{(CW - 1) {1'b0}}, blk_beat};
        if (blk_rq_valid && rq_ready) begin
          blk_next <= blk_next + blk_len;
        end
        if (blk_beat) begin
          blk_rcv <= blk_rcv + 1'b1;
        end
        if (blk_hdr_beat) begin
          hdr_valid <= 1'b1;
          if (rd_frame_beats > blk_end) begin
            blk_end <= rd_frame_beats;
          end
        end
        if (out_pop) begin
          out_word <= out_word + 1'b1;
        end
      end

      if (pbuf_id_valid) begin
        id_have <= 1'b1;
      end else if ((state == S_FC) && fc_ready) begin
        id_have <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (blk_hdr_beat) begin
      hdr <= rd_data[HDR_W-1:0];
    end
    if (pbuf_id_valid) begin
      id_reg <= pbuf_id;
    end
  end

  assign pbuf_wr_valid = out_valid && out_frame;
  assign pbuf_wr_data = buf_out_data;
  assign pbuf_wr_last = out_last;
  assign pbuf_wr_bytes = !out_last ? 6'd32 :
      ((hdr_len[4:0] == 5'd0) ? 6'd32 : {1'b0, hdr_len[4:0]});
  assign pbuf_wr_port = hdr[EL_RSM_HDR_PORT_LSB+:EL_PORT_W];

  // ==========================================================================
  // Buffer port muxes
  // ==========================================================================
  assign buf_in_valid  = (copy_on && !hdr_pushed) || (copy_on && pbuf_rsp_valid) ||
      (blk_beat && !blk_hdr_beat);
  assign buf_in_data   = blk_on ? rd_data :
      (!hdr_pushed ? {{(EL_AXI_DATA_W - HDR_W) {1'b0}}, hold_header} : pbuf_rsp_data);
  assign buf_out_ready = copy_w_fire || out_pop;

  // ==========================================================================
  // Overlap compare
  // ==========================================================================
  wire cmp_start = (state == S_CMP_NEXT) && ovl_any && !cmp_differ;
  wire cmp_rq_valid;
  wire [EL_AXI_ADDR_W-1:0] cmp_rq_addr;
  wire [EL_AXI_LEN_W-1:0] cmp_rq_len;
  assign ovl_clear = (state == S_CMP_WAIT) && !cmp_busy;

  el_rsm_cmp u_cmp (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_block_base(cfg_block_base),
      .load_start    (state == S_LOAD_INIT),
      .load_valid    (load_on && pbuf_rsp_valid),
      .load_data     (pbuf_rsp_data),
      .seg_seq       (cmd_pkt[EL_PKT_SEQ_LSB+:32]),
      .seg_plen      (cmd_plen),
      .seg_poff      (cmd_pkt[EL_PKT_POFF_LSB+:EL_OFF_W]),
      .start         (cmp_start),
      .ent_block     (ovl_block),
      .ent_seq       (ovl_seq),
      .ent_plen      (ovl_plen),
      .busy          (cmp_busy),
      .differ        (cmp_differ),
      .rq_valid      (cmp_rq_valid),
      .rq_ready      (rq_ready),
      .rq_addr       (cmp_rq_addr),
      .rq_len        (cmp_rq_len),
      .rd_valid      (rd_valid),
      .rd_tag        (rd_tag),
      .rd_data       (rd_data)
  );

  // ==========================================================================
  // Command sequence
  // ==========================================================================
  wire list_w_fire = (state == S_LIST_W) && w_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= S_IDLE;
      cmd_op      <= EL_RSOP_HOLD;
      cmd_compare <= 1'b0;
      cmd_fresh   <= 1'b0;
      refuse      <= 1'b0;
      conflict    <= 1'b0;
      stored      <= 1'b0;
      early       <= 1'b0;
      list_beat   <= 1'b0;
      cnt_inc     <= 3'd0;
    end else begin
      cnt_inc <= 3'd0;
      case (state)
        S_IDLE: begin
          refuse   <= 1'b0;
          conflict <= 1'b0;
          stored   <= 1'b0;
          early    <= 1'b0;
          if (tcp_fire) begin
            cmd_op      <= tcp_op;
            cmd_compare <= tcp_compare;
            cmd_fresh   <= tcp_fresh;
            state       <= tcp_fresh ? S_SCAN_GO : S_LIST_REQ;
          end
        end
        S_LIST_REQ: begin
          list_beat <= 1'b0;
          early     <= early || early_take;
          if (rq_ready) begin
            state <= S_LIST_RD;
          end
        end
        S_LIST_RD: begin
          early <= early || early_take;
          if (list_beat_fire) begin
            list_beat <= 1'b1;
            if (rd_last) begin
              state <= S_SCAN_GO;
            end
          end
        end
        S_SCAN_GO: begin
          early <= early || early_take;
          state <= S_SCAN;
        end
        S_SCAN: begin
          early <= early || early_take;
          if (!scan_busy) begin
            if (cmd_check) begin
              state <= S_EVAL;
            end else begin
              state <= (cmd_op == EL_RSOP_FREE) ? S_PUT : S_LIST_AW;
            end
          end
        end
        S_EVAL: begin
          state <= S_DECIDE;
        end
        S_DECIDE: begin
          if (cmd_compare) begin
            state <= ovl_any ? S_LOAD_INIT : S_PIN;
          end else if (early && (list_full || ovl_any)) begin
            state <= S_DROP;
          end else if (list_full || (cmd_len > MAX_HELD)) begin
            refuse <= 1'b1;
            state  <= S_NAK;
          end else if (early) begin
            stored <= 1'b1;
            state  <= S_COPY;
          end else begin
            state <= ovl_any ? S_LOAD_INIT : S_ALLOC;
          end
        end
        S_DROP: begin
          if (!copy_run && put_ready) begin
            early <= 1'b0;
            state <= S_DECIDE;
          end
        end
        S_LOAD_INIT: begin
          state <= S_LOAD;
        end
        S_LOAD: begin
          if (load_done) begin
            state <= S_CMP_NEXT;
          end
        end
        S_CMP_NEXT: begin
          state <= cmp_start ? S_CMP_WAIT : S_CMP_END;
        end
        S_CMP_WAIT: begin
          if (!cmp_busy) begin
            state <= S_CMP_NEXT;
          end
        end
        S_CMP_END: begin
          conflict <= cmp_differ;
          if (cmd_compare) begin
            state <= S_PIN;
          end else if ((cmp_differ && !cmd_keep) || list_all_held) begin
            refuse <= !cmp_differ;
            state  <= S_NAK;
          end else begin
            state <= S_ALLOC;
          end
        end
        S_ALLOC: begin
          if (alloc_valid) begin
            stored <= 1'b1;
            state  <= S_COPY;
          end else if (pool_empty) begin
            refuse <= !conflict;
            state  <= S_NAK;
          end
        end
        S_COPY: begin
          if (copy_fin) begin
            state <= S_VD;
          end
        end
        S_VD: begin
          if (pbuf_vd_ready) begin
            state <= S_LIST_AW;
          end
        end
        S_NAK: begin
          if (fc_ready) begin
            cnt_inc[CNT_REFUSED] <= refuse;
            // A record never written is written empty, so a later read finds it valid
            state <= (cmd_fresh && !stored) ? S_LIST_AW : S_UNPIN;
          end
        end
        S_PUT: begin
          if (!rel_any) begin
            state <= S_LIST_AW;
          end
        end
        S_LIST_AW: begin
          list_beat <= 1'b0;
          if (wq_ready) begin
            state <= S_LIST_W;
          end
        end
        S_LIST_W: begin
          if (list_w_fire) begin
            list_beat <= 1'b1;
            if (list_beat) begin
              if (cmd_hold) begin
                cnt_inc[CNT_HELD] <= stored;
                state <= (stored && conflict) ? S_NAK : S_UNPIN;
              end else if (cmd_op != EL_RSOP_FREE) begin
                state <= S_PIN;
              end else begin
                state <= S_IDLE;
              end
            end
          end
        end
        S_PIN: begin
          if (fc_op_ready) begin
            state <= cmd_compare ? S_ANS : (rel_any ? S_BLK_INIT : S_VOID);
          end
        end
        S_ANS, S_VOID: begin
          if (fc_ready) begin
            state <= S_UNPIN;
          end
        end
        S_BLK_INIT: begin
          state <= S_BLK;
        end
        S_BLK: begin
          if (blk_done) begin
            state <= S_ID;
          end
        end
        S_ID: begin
          if (id_have) begin
            state <= S_FC;
          end
        end
        S_FC: begin
          if (fc_ready) begin
            cnt_inc[CNT_RELEASED] <= 1'b1;
            state <= S_BLK_PUT;
          end
        end
        S_BLK_PUT: begin
          if (put_ready) begin
            state <= rel_last ? S_UNPIN : S_BLK_INIT;
          end
        end
        default: begin
          if (fc_op_ready) begin
            state <= S_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (tcp_fire) begin
      cmd_pkt   <= tcp_pkt;
      cmd_flow  <= tcp_flow;
      // A compare measures the frame's own bytes
      cmd_seq   <= tcp_compare ? tcp_pkt[EL_PKT_SEQ_LSB+:32] : tcp_seq;
      list_addr <= cfg_list_base + {{(EL_AXI_ADDR_W - EL_SLOT_W - 6) {1'b0}}, tcp_slot, 6'd0};
    end
    if (((state == S_ALLOC) && alloc_valid) || early_take) begin
      cur_block <= alloc_block;
    end else if (state == S_BLK_INIT) begin
      cur_block <= rel_block;
    end
    if ((copy_on && !hdr_pushed) || (state == S_BLK_INIT)) begin
      block_granule <= block_granule_next;
    end
    if (copy_init) begin
      frame_words <= cmd_len[EL_LEN_W-1:5] + {{(BW - 1) {1'b0}}, (cmd_len[4:0] != 5'd0)};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign tcp_ready = (state == S_IDLE) && store_ready;
  assign alloc_ready = (state == S_ALLOC) || early_take;

  assign pbuf_vd_valid = (state == S_VD);
  assign pbuf_vd_pkt = cmd_id;

  assign put_valid = ((state == S_PUT) && rel_any) || (state == S_BLK_PUT) ||
      ((state == S_DROP) && !copy_run);
  assign put_block = (state == S_PUT) ? rel_block : cur_block;

  // Block bursts stay inside the 2 KiB block, so the offset is ORed in
  wire [EL_AXI_ADDR_W-1:0] beat_addr_base = {block_granule, {EL_RSM_GRANULE_LSB{1'b0}}};
  wire [BW-1:0] beat_index = copy_on ? wr_beat : blk_next;
  wire [EL_AXI_ADDR_W-1:0] beat_addr = beat_addr_base |
      {{(EL_AXI_ADDR_W - BW - 5) {1'b0}}, beat_index, 5'd0};

  assign wq_valid = copy_wq_valid || (state == S_LIST_AW);
  assign wq_addr  = copy_on ? beat_addr : list_addr;
  assign wq_len   = copy_on ? ({1'b0, wr_len} - 1'b1) : 8'd1;
  assign w_valid  = (copy_on && wr_busy && buf_out_valid) || (state == S_LIST_W);
  assign w_data   = copy_on ? buf_out_data : list_out[list_beat*EL_AXI_DATA_W+:EL_AXI_DATA_W];

  wire cmp_on = (state == S_CMP_WAIT);
  assign rq_valid = blk_rq_valid || cmp_rq_valid || (state == S_LIST_REQ);
  assign rq_addr  = blk_on ? beat_addr : (cmp_on ? cmp_rq_addr : list_addr);
  assign rq_len   = blk_on ? ({1'b0, blk_len} - 1'b1) : (cmp_on ? cmp_rq_len : 8'd1);
  assign rq_tag   = (blk_on || cmp_on) ? EL_RSM_TAG_BLOCK : EL_RSM_TAG_LIST;

  // Re-injected record from the segment header, the refused record or the
  // compare answer
  always @* begin
    fc_pkt = {EL_PKT_W{1'b0}};
    if ((state == S_NAK) || (state == S_ANS)) begin
      fc_pkt = cmd_pkt;
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = (state == S_NAK) ? EL_PTYPE_HOLD_NAK :
          EL_PTYPE_REINJECT;
      fc_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {EL_AUX_W{1'b0}};
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = list_low;
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = list_count;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_CONFLICT] = conflict;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN] = (state == S_ANS);
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEPT] = (state == S_ANS) || stored;
    end else if (state == S_VOID) begin
      fc_pkt[EL_PKT_DIR_LSB] = cmd_dir;
      fc_pkt[EL_PKT_SEQ_LSB+:32] = cmd_seq;
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_VOID] = 1'b1;
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LAST_LSB] = 1'b1;
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = list_count;
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = list_low;
    end else begin
      fc_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] = id_reg;
      fc_pkt[EL_PKT_LEN_LSB+:EL_LEN_W] = hdr_len;
      fc_pkt[EL_PKT_PORT_LSB+:EL_PORT_W] = hdr[EL_RSM_HDR_PORT_LSB+:EL_PORT_W];
      fc_pkt[EL_PKT_DIR_LSB] = hdr[EL_RSM_HDR_DIR];
      fc_pkt[EL_PKT_POFF_LSB+:EL_OFF_W] = hdr[EL_RSM_HDR_POFF_LSB+:EL_OFF_W];
      fc_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] = hdr[EL_RSM_HDR_PLEN_LSB+:EL_LEN_W];
      fc_pkt[EL_PKT_SEQ_LSB+:32] = hdr[EL_RSM_HDR_SEQ_LSB+:32];
      fc_pkt[EL_PKT_FLAGS_LSB+:8] = hdr[EL_RSM_HDR_FLAGS_LSB+:8];
      fc_pkt[EL_PKT_ACK_LSB+:32] = hdr[EL_RSM_HDR_ACK_LSB+:32];
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      if (rel_last) begin
        fc_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {
          {(EL_AUX_W - EL_AUX_LAST_LSB - 1) {1'b0}}, 1'b1, list_count, list_low
        };
      end
    end
  end

  assign fc_valid    = (state == S_NAK) || (state == S_ANS) || (state == S_FC) || (state == S_VOID);
  assign fc_flow     = cmd_flow;
  assign fc_op_valid = (state == S_PIN) || (state == S_UNPIN);
  assign fc_op       = (state == S_PIN) ? EL_FCOP_PIN : EL_FCOP_UNPIN;
  assign fc_op_flow  = cmd_flow;

  assign idle        = (state == S_IDLE);

endmodule
