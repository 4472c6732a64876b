// ============================================================================
// el_pbuf_wr.v : frame writer, cell chaining and frame finish
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_wr (
    input  wire                          clk,
    input  wire                          rst_n,
    // words of the frame
    input  wire                          word_valid,
    output wire                          word_ready,
    input  wire [         EL_WORD_W-1:0] word_data,
    input  wire [        EL_BYTES_W-1:0] word_bytes,
    input  wire                          word_last,
    input  wire [         EL_PORT_W-1:0] word_port,
    // admission
    input  wire                          admit_ok,
    output wire                          admit,
    output wire                          done,
    output wire [EL_PBUF_CELL_CNT_W-1:0] done_cells,
    // spare cell
    input  wire                          spare_valid,
    input  wire [         EL_CELL_W-1:0] spare_cell,
    output wire                          spare_take,
    // bank request
    output wire                          req_valid,
    output wire [         EL_CELL_W-1:0] req_cell,
    output wire                          req_word,
    output wire                          req_link_write,
    output wire [         EL_CELL_W-1:0] req_link,
    output wire [         EL_WORD_W-1:0] req_data,
    input  wire                          req_grant,
    // frame information write
    output wire                          fin_valid,
    input  wire                          fin_ready,
    output wire [      EL_PBUF_FN_W-1:0] fin_frame,
    // packet id
    output wire                          id_valid,
    output wire [       EL_PKT_ID_W-1:0] id,
    output wire                          busy
);

  // ==========================================================================
  // State
  // ==========================================================================
  reg wr_in_frame;
  reg wr_discard;
  reg [EL_CELL_W-1:0] wr_head;
  reg [EL_CELL_W-1:0] wr_cell;
  reg [EL_PBUF_WORD_IDX_W-1:0] wr_word_index;
  reg [EL_LEN_W-1:0] wr_len;
  reg [EL_PORT_W-1:0] wr_port;
  reg [EL_PBUF_CELL_CNT_W-1:0] wr_cells;

  reg wr_req_valid;
  reg [EL_CELL_W-1:0] wr_req_cell;
  reg wr_req_word;
  reg wr_req_link_write;
  reg [EL_CELL_W-1:0] wr_req_link;
  reg [EL_WORD_W-1:0] wr_req_data;
  reg wr_req_end;

  reg wr_fin_valid;
  reg [EL_PBUF_FN_W-1:0] wr_fin_frame;
  reg [EL_PBUF_CELL_CNT_W-1:0] wr_fin_cells;
  reg wr_id_valid;
  reg [EL_PKT_ID_W-1:0] wr_id;
  reg wr_done;
  reg [EL_PBUF_CELL_CNT_W-1:0] wr_done_cells;

  // ==========================================================================
  // Word acceptance
  // ==========================================================================
  wire wr_first = !wr_in_frame;
  wire wr_odd = wr_word_index[0];
  wire wr_final = word_last || (wr_word_index == EL_PBUF_LAST_WORD);
  wire wr_need_next = wr_odd && !wr_final;
  wire wr_req_free = !wr_req_valid || req_grant;
  wire wr_end_grant = wr_req_valid && req_grant && wr_req_end;

  // A truncated frame finishes when its last word arrives and its stored
  // words are all written.
  wire wr_discard_ok = !word_last || (!wr_req_valid && !wr_fin_valid);
  // A last word waits until the finish of the frame before has gone
  wire wr_fin_busy = wr_fin_valid || (wr_req_valid && wr_req_end);
  wire wr_store_ok = wr_req_free &&
      (!wr_first || (admit_ok && spare_valid)) &&
      (!wr_need_next || spare_valid) &&
      (!word_last || !wr_fin_busy);
  wire wr_accept = word_valid && (wr_discard ? wr_discard_ok : wr_store_ok);
  wire wr_store = wr_accept && !wr_discard;
  wire wr_discard_end = wr_accept && wr_discard && word_last;
  wire wr_take = wr_store && (wr_first || wr_need_next);

  wire [EL_CELL_W-1:0] wr_word_cell = wr_first ? spare_cell : wr_cell;
  wire [EL_LEN_W-1:0] wr_len_next = (wr_first ? {EL_LEN_W{1'b0}} : wr_len) +
      {{(EL_LEN_W - EL_BYTES_W) {1'b0}}, word_bytes};
  wire [EL_PBUF_CELL_CNT_W-1:0] wr_cells_next =
      (wr_first ? {EL_PBUF_CELL_CNT_W{1'b0}} : wr_cells) +
      {{(EL_PBUF_CELL_CNT_W - 1) {1'b0}}, wr_take};

  // ==========================================================================
  // Frame state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_in_frame   <= 1'b0;
      wr_discard    <= 1'b0;
      wr_head       <= {EL_CELL_W{1'b0}};
      wr_cell       <= {EL_CELL_W{1'b0}};
      wr_word_index <= {EL_PBUF_WORD_IDX_W{1'b0}};
      wr_len        <= {EL_LEN_W{1'b0}};
      wr_port       <= {EL_PORT_W{1'b0}};
      wr_cells      <= {EL_PBUF_CELL_CNT_W{1'b0}};
    end else if (wr_store) begin
      wr_in_frame   <= !word_last;
      wr_discard    <= !word_last && (wr_word_index == EL_PBUF_LAST_WORD);
      wr_word_index <= word_last ? {EL_PBUF_WORD_IDX_W{1'b0}} : wr_word_index + 1'b1;
      wr_len        <= wr_len_next;
      wr_cells      <= wr_cells_next;
      if (wr_first) begin
        wr_head <= spare_cell;
        wr_port <= word_port;
      end
      if (wr_take) begin
        wr_cell <= spare_cell;
      end
    end else if (wr_discard_end) begin
      wr_in_frame <= 1'b0;
      wr_discard  <= 1'b0;
    end
  end

  // ==========================================================================
  // Bank request
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_valid      <= 1'b0;
      wr_req_cell       <= {EL_CELL_W{1'b0}};
      wr_req_word       <= 1'b0;
      wr_req_link_write <= 1'b0;
      wr_req_link       <= {EL_CELL_W{1'b0}};
      wr_req_end        <= 1'b0;
    end else if (wr_store) begin
      wr_req_valid      <= 1'b1;
      wr_req_cell       <= wr_word_cell;
      wr_req_word       <= wr_odd;
      wr_req_link_write <= wr_need_next;
      wr_req_link       <= spare_cell;
      wr_req_end        <= word_last;
    end else if (req_grant) begin
      wr_req_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wr_store) begin
      wr_req_data <= word_data;
    end
  end

  // ==========================================================================
  // Finish and packet id
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fin_valid  <= 1'b0;
      wr_fin_frame  <= {EL_PBUF_FN_W{1'b0}};
      wr_fin_cells  <= {EL_PBUF_CELL_CNT_W{1'b0}};
      wr_id_valid   <= 1'b0;
      wr_id         <= {EL_PKT_ID_W{1'b0}};
      wr_done       <= 1'b0;
      wr_done_cells <= {EL_PBUF_CELL_CNT_W{1'b0}};
    end else begin
      if (wr_end_grant || wr_discard_end) begin
        wr_fin_valid <= 1'b1;
        wr_fin_frame <= {wr_port, wr_len, wr_head};
        wr_fin_cells <= wr_cells;
      end else if (fin_ready) begin
        wr_fin_valid <= 1'b0;
      end
      wr_id_valid   <= wr_fin_valid && fin_ready;
      wr_done       <= wr_fin_valid && fin_ready;
      wr_id         <= wr_fin_frame[EL_PBUF_FN_PKT_LSB+:EL_PKT_ID_W];
      wr_done_cells <= wr_fin_cells;
    end
  end

  assign word_ready     = wr_accept;
  assign admit          = wr_store && wr_first;
  assign done           = wr_done;
  assign done_cells     = wr_done_cells;
  assign spare_take     = wr_take;
  assign req_valid      = wr_req_valid;
  assign req_cell       = wr_req_cell;
  assign req_word       = wr_req_word;
  assign req_link_write = wr_req_link_write;
  assign req_link       = wr_req_link;
  assign req_data       = wr_req_data;
  assign fin_valid      = wr_fin_valid;
  assign fin_frame      = wr_fin_frame;
  assign id_valid       = wr_id_valid;
  assign id             = wr_id;
  assign busy           = wr_in_frame || wr_req_valid || wr_fin_valid || wr_id_valid;

endmodule
