// ============================================================================
// el_pbuf_egress.v : egress streamer from cell chains to m_axis
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_egress (
    input  wire                      clk,
    input  wire                      rst_n,
    // frames to send
    input  wire                      job_valid,
    output wire                      job_ready,
    input  wire [  EL_PBUF_JB_W-1:0] job,
    // bank reads
    output wire                      req_valid,
    output wire [     EL_CELL_W-1:0] req_cell,
    output wire                      req_word,
    output wire                      req_link_use,
    input  wire                      req_grant,
    input  wire [     EL_WORD_W-1:0] bank_rdata,
    input  wire [     EL_CELL_W-1:0] link_rdata,
    // returned cells
    output wire                      free_valid,
    input  wire                      free_ready,
    output wire [     EL_CELL_W-1:0] free_cell,
    // stream out
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,
    output wire [EL_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire [EL_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                      m_axis_tlast,
    output wire [    EL_TUSER_W-1:0] m_axis_tuser,
    // sent frame count
    output wire                      tx_frame,
    output wire [      EL_LEN_W-1:0] tx_bytes,
    output wire                      busy
);

  // ==========================================================================
  // Read issue state
  // ==========================================================================
  reg eg_active;
  reg [EL_CELL_W-1:0] eg_cell;
  reg [EL_CELL_W-1:0] eg_next;
  reg eg_next_valid;
  reg [EL_PBUF_WORD_IDX_W-1:0] eg_word_index;
  reg [EL_PBUF_WORD_IDX_W-1:0] eg_word_final;
  reg [EL_LEN_W-1:0] eg_len;
  reg [EL_PORT_W-1:0] eg_port;

  wire [EL_PBUF_OUT_COUNT_W-1:0] eg_buf_count;
  wire [EL_PBUF_IN_COUNT_W-1:0] eg_free_count;
  wire eg_free_in_ready;

  reg eg_valid_s1;
  reg eg_first_word_s1;
  reg [EL_BYTES_W-1:0] eg_bytes_s1;
  reg eg_last_s1;
  reg [EL_PORT_W-1:0] eg_port_s1;
  reg [EL_LEN_W-1:0] eg_len_s1;

  // Words of the frame: ceil(len / 32)
  wire [EL_LEN_W-1:0] eg_job_len = job[EL_PBUF_JB_LEN_LSB+:EL_LEN_W];
  wire [EL_PBUF_WORD_IDX_W-1:0] eg_job_final = eg_job_len[EL_LEN_W-2:5] -
      {{(EL_PBUF_WORD_IDX_W - 1) {1'b0}}, (eg_job_len[4:0] == 5'd0)};

  wire eg_odd = eg_word_index[0];
  wire eg_cell_switch = !eg_odd && (eg_word_index != {EL_PBUF_WORD_IDX_W{1'b0}});
  wire eg_final = (eg_word_index == eg_word_final);
  wire eg_frees_cell = eg_odd || eg_final;
  // Word 0 of a cell reads the link when a later cell follows
  wire eg_link_need = !eg_odd &&
      (eg_word_final[EL_PBUF_WORD_IDX_W-1:1] != eg_word_index[EL_PBUF_WORD_IDX_W-1:1]);
  wire eg_buf_in_ready;
  wire eg_credit = eg_buf_in_ready &&
      (({1'b0, eg_buf_count} + {{EL_PBUF_OUT_COUNT_W{1'b0}}, eg_valid_s1}) <
      EL_PBUF_OUT_WORDS[EL_PBUF_OUT_COUNT_W:0]);
  wire eg_issue_ok = eg_active && eg_credit && (!eg_cell_switch || eg_next_valid) &&
      (!eg_frees_cell || (eg_free_count < EL_PBUF_IN_DEPTH[EL_PBUF_IN_COUNT_W-1:0] &&
      eg_free_in_ready));
  wire eg_issue = eg_issue_ok && req_grant;
  wire [EL_CELL_W-1:0] eg_issue_cell = eg_cell_switch ? eg_next : eg_cell;
  wire eg_start = !eg_active && job_valid;

  // Bytes of the issued word
  wire [4:0] eg_tail_bytes = eg_len[4:0];
  wire [EL_BYTES_W-1:0] eg_word_bytes =
      (eg_final && (eg_tail_bytes != 5'd0)) ? {1'b0, eg_tail_bytes} : EL_PBUF_WORD_FULL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_active     <= 1'b0;
      eg_cell       <= {EL_CELL_W{1'b0}};
      eg_next       <= {EL_CELL_W{1'b0}};
      eg_next_valid <= 1'b0;
      eg_word_index <= {EL_PBUF_WORD_IDX_W{1'b0}};
      eg_word_final <= {EL_PBUF_WORD_IDX_W{1'b0}};
      eg_len        <= {EL_LEN_W{1'b0}};
      eg_port       <= {EL_PORT_W{1'b0}};
    end else begin
      if (eg_start) begin
        eg_active     <= 1'b1;
        eg_cell       <= job[EL_PBUF_JB_PKT_LSB+:EL_CELL_W];
        eg_word_index <= {EL_PBUF_WORD_IDX_W{1'b0}};
        eg_word_final <= eg_job_final;
        eg_len        <= eg_job_len;
        eg_port       <= job[EL_PBUF_JB_PORT_LSB+:EL_PORT_W];
      end else if (eg_issue) begin
        eg_active     <= !eg_final;
        eg_word_index <= eg_word_index + 1'b1;
        if (eg_cell_switch) begin
          eg_cell <= eg_next;
        end
      end

      // Next cell from the link read beside word 0
      if (eg_valid_s1 && eg_first_word_s1) begin
        eg_next_valid <= 1'b1;
        eg_next       <= link_rdata;
      end else if (eg_start || (eg_issue && eg_cell_switch)) begin
        eg_next_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_valid_s1      <= 1'b0;
      eg_first_word_s1 <= 1'b0;
      eg_bytes_s1      <= {EL_BYTES_W{1'b0}};
      eg_last_s1       <= 1'b0;
      eg_port_s1       <= {EL_PORT_W{1'b0}};
      eg_len_s1        <= {EL_LEN_W{1'b0}};
    end else begin
      eg_valid_s1      <= eg_issue;
      eg_first_word_s1 <= eg_issue && eg_link_need;
      eg_bytes_s1      <= eg_word_bytes;
      eg_last_s1       <= eg_final;
      eg_port_s1       <= eg_port;
      eg_len_s1        <= eg_len;
    end
  end

  // Returned cells
  el_fifo #(
      .WIDTH(EL_CELL_W),
      .DEPTH(EL_PBUF_IN_DEPTH)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eg_issue && eg_frees_cell),
      .in_ready (eg_free_in_ready),
      .in_data  (eg_issue_cell),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_cell),
      .count    (eg_free_count)
  );

  // Word buffer
  wire                    eg_word_valid;
  wire                    eg_word_pop;
  wire [EL_PBUF_EW_W-1:0] eg_word;

  el_fifo #(
      .WIDTH(EL_PBUF_EW_W),
      .DEPTH(EL_PBUF_OUT_WORDS)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eg_valid_s1),
      .in_ready (eg_buf_in_ready),
      .in_data  ({eg_len_s1, eg_port_s1, eg_last_s1, eg_bytes_s1, bank_rdata}),
      .out_valid(eg_word_valid),
      .out_ready(eg_word_pop),
      .out_data (eg_word),
      .count    (eg_buf_count)
  );

  // ==========================================================================
  // Beat output
  // ==========================================================================
  reg eg_half;
  reg eg_out_valid;
  reg [EL_AXIS_DATA_W-1:0] eg_out_data;
  reg [EL_AXIS_KEEP_W-1:0] eg_out_keep;
  reg eg_out_last;
  reg [EL_PORT_W-1:0] eg_out_port;
  reg [EL_LEN_W-1:0] eg_out_len;
  reg eg_tx_frame;
  reg [EL_LEN_W-1:0] eg_tx_bytes;

  wire [EL_BYTES_W-1:0] eg_head_bytes = eg_word[EL_PBUF_EW_BYTES_LSB+:EL_BYTES_W];
  wire eg_head_last = eg_word[EL_PBUF_EW_LAST_LSB];
  wire eg_two_beats = (eg_head_bytes > EL_PBUF_WORD_HALF);
  wire [EL_PBUF_BEAT_BYTES_W-1:0] eg_beat_bytes =
      eg_half ? (eg_head_bytes[4:0] - EL_PBUF_BEAT_FULL) :
      (eg_two_beats ? EL_PBUF_BEAT_FULL : eg_head_bytes[4:0]);
  wire eg_beat_last = eg_head_last && (eg_half || !eg_two_beats);
  wire eg_out_free = !eg_out_valid || m_axis_tready;
  wire eg_beat_load = eg_word_valid && eg_out_free;
  wire [EL_AXIS_KEEP_W-1:0] eg_beat_keep = ~({EL_AXIS_KEEP_W{1'b1}} << eg_beat_bytes) |
      {EL_AXIS_KEEP_W{eg_beat_bytes[4]}};

  assign eg_word_pop = eg_beat_load && (eg_half || !eg_two_beats);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_half      <= 1'b0;
      eg_out_valid <= 1'b0;
      eg_out_keep  <= {EL_AXIS_KEEP_W{1'b0}};
      eg_out_last  <= 1'b0;
      eg_out_port  <= {EL_PORT_W{1'b0}};
      eg_tx_frame  <= 1'b0;
      eg_tx_bytes  <= {EL_LEN_W{1'b0}};
      eg_out_len   <= {EL_LEN_W{1'b0}};
    end else begin
      if (eg_beat_load) begin
        eg_half      <= !eg_half && eg_two_beats;
        eg_out_valid <= 1'b1;
        eg_out_keep  <= eg_beat_keep;
        eg_out_last  <= eg_beat_last;
        eg_out_port  <= eg_word[EL_PBUF_EW_PORT_LSB+:EL_PORT_W];
        eg_out_len   <= eg_word[EL_PBUF_EW_LEN_LSB+:EL_LEN_W];
      end else if (m_axis_tready) begin
        eg_out_valid <= 1'b0;
      end
      eg_tx_frame <= eg_out_valid && m_axis_tready && eg_out_last;
      eg_tx_bytes <= eg_out_len;
    end
  end

  always @(posedge clk) begin
    if (eg_beat_load) begin
      eg_out_data <= eg_half ? eg_word[EL_AXIS_DATA_W+:EL_AXIS_DATA_W] : eg_word[0+:EL_AXIS_DATA_W];
    end
  end

  assign job_ready = eg_start;
  assign req_valid = eg_issue_ok;
  assign req_cell = eg_issue_cell;
  assign req_word = eg_odd;
  assign req_link_use = eg_link_need;
  assign m_axis_tvalid = eg_out_valid;
  assign m_axis_tdata = eg_out_data;
  assign m_axis_tkeep = eg_out_keep;
  assign m_axis_tlast = eg_out_last;
  assign m_axis_tuser = {1'b0, eg_out_port};
  assign tx_frame = eg_tx_frame;
  assign tx_bytes = eg_tx_bytes;
  assign busy          = eg_active || eg_valid_s1 || eg_word_valid || eg_out_valid ||
      free_valid || (eg_buf_count != 0);

endmodule
