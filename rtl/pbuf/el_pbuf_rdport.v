// ============================================================================
// el_pbuf_rdport.v : word read port with in-order pulse responses
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_rdport (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rd_valid,
    output wire                    rd_ready,
    input  wire [   EL_CELL_W-1:0] rd_cell,
    input  wire                    rd_word,
    input  wire [EL_PRD_TAG_W-1:0] rd_tag,
    output wire                    req_valid,
    output wire [   EL_CELL_W-1:0] req_cell,
    output wire                    req_word,
    output wire                    req_link_use,
    output wire                    req_aged,
    input  wire                    req_grant,
    input  wire [   EL_WORD_W-1:0] bank_rdata,
    input  wire [   EL_CELL_W-1:0] link_rdata,
    input  wire                    link_write,
    input  wire [   EL_CELL_W-1:0] link_write_cell,
    output wire                    rsp_valid,
    output wire [   EL_WORD_W-1:0] rsp_data,
    output wire [   EL_CELL_W-1:0] rsp_next,
    output wire [EL_PRD_TAG_W-1:0] rsp_tag,
    output wire                    busy
);

  // ==========================================================================
  // Request queue
  // ==========================================================================
  wire [EL_PBUF_RQ_W-1:0] rd_head;
  wire [$clog2(EL_PBUF_IN_DEPTH+1)-1:0] rd_count;

  el_fifo #(
      .WIDTH(EL_PBUF_RQ_W),
      .DEPTH(EL_PBUF_IN_DEPTH)
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid),
      .in_ready (rd_ready),
      .in_data  ({rd_tag, rd_word, rd_cell}),
      .out_valid(req_valid),
      .out_ready(req_grant),
      .out_data (rd_head),
      .count    (rd_count)
  );

  // ==========================================================================
  // Wait of the head request
  // ==========================================================================
  reg [EL_PBUF_AGE_W-1:0] rd_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_age <= {EL_PBUF_AGE_W{1'b0}};
    end else if (!req_valid || req_grant) begin
      rd_age <= {EL_PBUF_AGE_W{1'b0}};
    end else if (rd_age != EL_PBUF_AGE_LIMIT) begin
      rd_age <= rd_age + EL_PBUF_AGE_STEP;
    end
  end

  // ==========================================================================
  // Next cell of the last cell read
  // ==========================================================================
  // Both words of a cell share one link read. A link write to the remembered
  // cell means it was freed and taken again, so the copy is dropped.
  reg                  rd_known;
  reg  [EL_CELL_W-1:0] rd_known_cell;
  reg  [EL_CELL_W-1:0] rd_known_next;
  reg                  rd_link_s1;

  wire [EL_CELL_W-1:0] rd_head_cell = rd_head[EL_PBUF_RQ_CELL_LSB+:EL_CELL_W];
  wire                 rd_hit = rd_known && (rd_known_cell == rd_head_cell);
  wire                 rd_link_grant = req_valid && req_grant && !rd_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_known   <= 1'b0;
      rd_link_s1 <= 1'b0;
    end else begin
      rd_link_s1 <= rd_link_grant;
      if (rd_link_grant) begin
        rd_known <= 1'b1;
      end else if (link_write && (link_write_cell == rd_known_cell)) begin
        rd_known <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_link_grant) begin
      rd_known_cell <= rd_head_cell;
    end
    if (rd_link_s1) begin
      rd_known_next <= link_rdata;
    end
  end

  // ==========================================================================
  // Response pipeline
  // ==========================================================================
  reg                    rd_valid_s1;
  reg [EL_PRD_TAG_W-1:0] rd_tag_s1;
  reg                    rd_rsp_valid;
  reg [   EL_WORD_W-1:0] rd_rsp_data;
  reg [   EL_CELL_W-1:0] rd_rsp_next;
  reg [EL_PRD_TAG_W-1:0] rd_rsp_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1  <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      rd_valid_s1  <= req_valid && req_grant;
      rd_rsp_valid <= rd_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (req_valid && req_grant) begin
      rd_tag_s1 <= rd_head[EL_PBUF_RQ_TAG_LSB+:EL_PRD_TAG_W];
    end
    if (rd_valid_s1) begin
      rd_rsp_data <= bank_rdata;
      rd_rsp_next <= rd_link_s1 ? link_rdata : rd_known_next;
      rd_rsp_tag  <= rd_tag_s1;
    end
  end

  assign req_cell     = rd_head_cell;
  assign req_word     = rd_head[EL_PBUF_RQ_WORD_LSB];
  assign req_link_use = !rd_hit;
  assign req_aged     = req_valid && (rd_age == EL_PBUF_AGE_LIMIT);
  assign rsp_valid    = rd_rsp_valid;
  assign rsp_data     = rd_rsp_data;
  assign rsp_next     = rd_rsp_next;
  assign rsp_tag      = rd_rsp_tag;
  assign busy         = req_valid || rd_valid_s1 || rd_rsp_valid || (rd_count != 0);

endmodule
