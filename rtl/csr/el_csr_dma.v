// ============================================================================
// el_csr_dma.v : rule-image DMA and generation slots
// ============================================================================

`include "el_defs.vh"
`include "el_csr_defs.vh"
`include "el_img_defs.vh"

module el_csr_dma (
    input wire clk,
    input wire rst_n,

    // control
    input  wire                     start,
    input  wire                     replace,
    input  wire [EL_AXI_ADDR_W-1:0] src,
    output wire                     busy,
    output reg                      done_set,
    output reg                      error_set,
    output reg  [     EL_GEN_W-1:0] cur_gen,
    output reg  [              1:0] gen_valid,
    output reg  [              5:0] gen_ndfa,
    output wire [              1:0] gen_drain,
    input  wire [              1:0] gen_busy,
    input  wire [              1:0] gen_live,

    // DRAM reads
    output wire                     axi_arvalid,
    input  wire                     axi_arready,
    output wire [ EL_AXI_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,
    input  wire                     axi_rvalid,
    output wire                     axi_rready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_rtag,
    input  wire [EL_AXI_DATA_W-1:0] axi_rdata,
    input  wire [              1:0] axi_rresp,
    input  wire                     axi_rlast,

    // rule memory and action table writes
    output wire                      dfa_rld_valid,
    input  wire                      dfa_rld_ready,
    output wire                      dfa_rld_target,
    output wire [      EL_GEN_W-1:0] dfa_rld_gen,
    output wire [  EL_DFA_IDX_W-1:0] dfa_rld_dfa,
    output wire [EL_RULE_ADDR_W-1:0] dfa_rld_addr,
    output wire [     EL_WORD_W-1:0] dfa_rld_data,
    output wire                      act_ald_valid,
    input  wire                      act_ald_ready,
    output wire [      EL_GEN_W-1:0] act_ald_gen,
    output wire [               5:0] act_ald_addr,
    output wire [     EL_WORD_W-1:0] act_ald_data
);

  // ==========================================================================
  // Sizes and state
  // ==========================================================================
  localparam integer COUNT_W = EL_CSR_DMA_COUNT_W;
  localparam integer RULE_SHIFT = $clog2(EL_IMG_WORD_ACTIONS);

  reg [2:0] dma_state;
  reg [EL_AXI_ADDR_W-1:0] dma_next_addr;
  reg [COUNT_W-1:0] dma_to_request;
  reg [COUNT_W-1:0] dma_to_consume;
  reg [COUNT_W-1:0] dma_word_index;
  reg [6:0] dma_credit;
  reg dma_bad_read;

  // header fields
  reg [2:0] dma_dfas;
  reg [EL_RULE_ADDR_W-1:0] dma_base;
  reg [COUNT_W-1:0] dma_words;
  reg [6:0] dma_actions;
  reg [EL_GEN_W-1:0] dma_slot;

  // per-slot rule ranges
  reg [EL_RULE_ADDR_W-1:0] dma_slot_base[0:1];
  reg [COUNT_W-1:0] dma_slot_words[0:1];

  // ==========================================================================
  // Burst requests
  // ==========================================================================
  wire [7:0] dma_to_boundary = 8'd128 - {1'b0, dma_next_addr[11:5]};
  wire [COUNT_W-1:0] dma_len_req = (dma_to_request < EL_CSR_DMA_BURST[COUNT_W-1:0]) ?
                                   dma_to_request : EL_CSR_DMA_BURST[COUNT_W-1:0];
  wire [COUNT_W-1:0] dma_len_fit = (dma_len_req > {8'd0, dma_to_boundary}) ?
                                   {8'd0, dma_to_boundary} : dma_len_req;
  wire dma_fetching = (dma_state == EL_CSR_DMA_HEADER) || (dma_state == EL_CSR_DMA_BODY);
  wire dma_can_ask = dma_fetching && (dma_to_request != {COUNT_W{1'b0}}) &&
                     ({9'd0, dma_credit} >= dma_len_fit);
  wire dma_ar_fire = axi_arvalid && axi_arready;

  assign axi_arvalid = dma_can_ask;
  assign axi_artag   = {EL_AXI_TAG_W{1'b0}};
  assign axi_araddr  = dma_next_addr;
  assign axi_arlen   = dma_len_fit[EL_AXI_LEN_W-1:0] - 1'b1;

  // ==========================================================================
  // Read data buffer
  // ==========================================================================
  wire               dma_buf_valid;
  wire               dma_buf_ready;
  wire [EL_WORD_W:0] dma_buf_data;
  wire               dma_buf_in_ready;
  wire [        5:0] dma_buf_count;

  el_fifo_sram #(
      .WIDTH(EL_WORD_W + 1),
      .DEPTH(EL_CSR_DMA_BUFFER)
  ) u_read_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_rvalid),
      .in_ready (dma_buf_in_ready),
      .in_data  ({axi_rresp != EL_AXI_RESP_OKAY, axi_rdata}),
      .out_valid(dma_buf_valid),
      .out_ready(dma_buf_ready),
      .out_data (dma_buf_data),
      .count    (dma_buf_count)
  );

  assign axi_rready = dma_buf_in_ready;

  // ==========================================================================
  // Word routing
  // ==========================================================================
  // Body word k (k = 0 after the header) is a DFA header for k < D, an
  // action word for k < D + A, and a rule word otherwise.
  wire [EL_WORD_W-1:0] dma_word = dma_buf_data[EL_WORD_W-1:0];
  wire dma_word_bad = dma_buf_data[EL_WORD_W];
  wire dma_is_hdr = (dma_word_index < {13'd0, dma_dfas});
  wire dma_is_action = !dma_is_hdr && (dma_word_index < ({13'd0, dma_dfas} + {9'd0, dma_actions}));
  wire [COUNT_W-1:0] dma_action_index = dma_word_index - {13'd0, dma_dfas};
  wire [COUNT_W-1:0] dma_rule_index = dma_word_index - {13'd0, dma_dfas} - {9'd0, dma_actions};
  wire dma_body_word = (dma_state == EL_CSR_DMA_BODY) && dma_buf_valid;

  assign dfa_rld_valid  = dma_body_word && !dma_is_action;
  assign dfa_rld_target = dma_is_hdr ? EL_RLD_TGT_HDR[0] : EL_RLD_TGT_RULE[0];
  assign dfa_rld_gen    = dma_slot;
  assign dfa_rld_dfa    = dma_word_index[EL_DFA_IDX_W-1:0];
  assign dfa_rld_addr   = dma_base + dma_rule_index[EL_RULE_ADDR_W-1:0];
  assign dfa_rld_data   = dma_word;
  assign act_ald_valid  = dma_body_word && dma_is_action;
  assign act_ald_gen    = dma_slot;
  assign act_ald_addr   = dma_action_index[5:0];
  assign act_ald_data   = dma_word;

  // tag and last are implied by the single in-order stream
  /* verilator lint_off UNUSEDSIGNAL */
  wire dma_unused = ^{axi_rtag, axi_rlast, dma_buf_count, src[4:0], dma_action_index[15:6],
                      dma_rule_index[15:14]};
  /* verilator lint_on UNUSEDSIGNAL */

  wire dma_body_pop = dma_body_word && (dma_is_action ? act_ald_ready : dfa_rld_ready);
  wire dma_header_pop = (dma_state == EL_CSR_DMA_HEADER) && dma_buf_valid;

  assign dma_buf_ready = dma_body_pop || dma_header_pop;

  // ==========================================================================
  // Header check and slot choice
  // ==========================================================================
  wire [2:0] hdr_dfas = dma_word[EL_IMG_GEN_DFAS_LSB+:EL_IMG_GEN_DFAS_W];
  wire [13:0] hdr_base = dma_word[EL_IMG_GEN_BASE_LSB+:EL_IMG_GEN_BASE_W];
  wire [14:0] hdr_words = dma_word[EL_IMG_GEN_WORDS_LSB+:EL_IMG_GEN_WORDS_W];
  wire [6:0] hdr_actions = dma_word[EL_IMG_GEN_ACTIONS_LSB+:EL_IMG_GEN_ACTIONS_W];
  wire [12:0] hdr_rules = dma_word[EL_IMG_GEN_RULES_LSB+:EL_IMG_GEN_RULES_W];

  // action words: ceil(rules / 64)
  wire [13:0] hdr_rules_up = {1'b0, hdr_rules} + (EL_IMG_WORD_ACTIONS[13:0] - 14'd1);
  wire [7:0] hdr_actions_need = hdr_rules_up[13:RULE_SHIFT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire hdr_unused = ^hdr_rules_up[RULE_SHIFT-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire hdr_good = (dma_word[EL_IMG_GEN_MAGIC_LSB+:EL_IMG_GEN_MAGIC_W] == EL_IMG_MAGIC) &&
                  (dma_word[EL_IMG_GEN_VERSION_LSB+:EL_IMG_GEN_VERSION_W] == EL_IMG_VERSION) &&
                  (hdr_dfas != 3'd0) && (hdr_dfas <= EL_IMG_DFAS_MAX[2:0]) &&
                  (hdr_base[5:0] == 6'd0) && (hdr_words != 15'd0) &&
                  ({1'b0, hdr_base} + hdr_words <= EL_IMG_WORDS[14:0]) &&
                  (hdr_rules != 13'd0) && (hdr_rules <= EL_IMG_RULES_MAX[12:0]) &&
                  ({1'b0, hdr_actions} == hdr_actions_need) && !dma_word_bad;

  // The slot other than the current one is free when it holds nothing or
  // nothing uses it any more.
  wire [EL_GEN_W-1:0] dma_other = ~cur_gen;
  wire dma_other_free = !gen_valid[dma_other] || (!gen_live[dma_other] && !gen_busy[dma_other]);
  wire dma_first = (gen_valid == 2'b00);
  wire [EL_GEN_W-1:0] dma_target = dma_first ? cur_gen : dma_other;
  wire dma_target_ready = dma_first || dma_other_free || (replace && !gen_busy[dma_other]);

  // The rule words must not land on the generation that new flows use.
  wire [14:0] dma_cur_end = {1'b0, dma_slot_base[cur_gen]} + dma_slot_words[cur_gen][14:0];
  wire [14:0] dma_new_end = {1'b0, dma_base} + dma_words[14:0];
  wire dma_overlap = !dma_first && gen_valid[cur_gen] &&
                     ({1'b0, dma_base} < dma_cur_end) &&
                     ({1'b0, dma_slot_base[cur_gen]} < dma_new_end);

  // In replace mode the slot being overwritten stops taking jobs from the
  // wait until its last word is written.
  reg dma_replacing;

  assign gen_drain = ((dma_state == EL_CSR_DMA_WAIT && replace && !dma_first) ||
                      (dma_state == EL_CSR_DMA_BODY && dma_replacing)) ?
                     (2'b01 << dma_other) : 2'b00;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire [COUNT_W-1:0] dma_body_words = {13'd0, dma_dfas} + {9'd0, dma_actions} + dma_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_state         <= EL_CSR_DMA_IDLE;
      dma_next_addr     <= {EL_AXI_ADDR_W{1'b0}};
      dma_to_request    <= {COUNT_W{1'b0}};
      dma_to_consume    <= {COUNT_W{1'b0}};
      dma_word_index    <= {COUNT_W{1'b0}};
      dma_credit        <= EL_CSR_DMA_BUFFER[6:0];
      dma_bad_read      <= 1'b0;
      dma_dfas          <= 3'd0;
      dma_base          <= {EL_RULE_ADDR_W{1'b0}};
      dma_words         <= {COUNT_W{1'b0}};
      dma_actions       <= 7'd0;
      dma_slot          <= {EL_GEN_W{1'b0}};
      dma_replacing     <= 1'b0;
      cur_gen           <= {EL_GEN_W{1'b0}};
      gen_valid         <= 2'b00;
      gen_ndfa          <= 6'd0;
      done_set          <= 1'b0;
      error_set         <= 1'b0;
      dma_slot_base[0]  <= {EL_RULE_ADDR_W{1'b0}};
      dma_slot_base[1]  <= {EL_RULE_ADDR_W{1'b0}};
      dma_slot_words[0] <= {COUNT_W{1'b0}};
      dma_slot_words[1] <= {COUNT_W{1'b0}};
    end else begin
      done_set   <= 1'b0;
      error_set  <= 1'b0;

      // credits: taken per burst, returned per consumed word
      dma_credit <= dma_credit - (dma_ar_fire ? dma_len_fit[6:0] : 7'd0) + {6'd0, dma_buf_ready};
      if (dma_ar_fire) begin
        dma_next_addr  <= dma_next_addr + {{(EL_AXI_ADDR_W - COUNT_W - 5) {1'b0}}, dma_len_fit, 5'd0};
        dma_to_request <= dma_to_request - dma_len_fit;
      end

      case (dma_state)
        EL_CSR_DMA_IDLE: begin
          if (start) begin
            dma_state      <= EL_CSR_DMA_HEADER;
            dma_next_addr  <= {src[EL_AXI_ADDR_W-1:5], 5'd0};
            dma_to_request <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
            dma_bad_read   <= 1'b0;
          end
        end

        EL_CSR_DMA_HEADER: begin
          if (dma_header_pop) begin
            dma_dfas    <= hdr_dfas;
            dma_base    <= hdr_base;
            dma_words   <= {1'b0, hdr_words};
            dma_actions <= hdr_actions;
            dma_state   <= hdr_good ? EL_CSR_DMA_CHECK : EL_CSR_DMA_FINISH;
            dma_bad_read <= !hdr_good;
          end
        end

        EL_CSR_DMA_CHECK: begin
          if (dma_overlap) begin
            dma_state    <= EL_CSR_DMA_FINISH;
            dma_bad_read <= 1'b1;
          end else begin
            dma_state <= EL_CSR_DMA_WAIT;
          end
        end

        EL_CSR_DMA_WAIT: begin
          if (dma_target_ready) begin
            dma_slot              <= dma_target;
            dma_replacing         <= !dma_first && !dma_other_free;
            gen_valid[dma_target] <= 1'b0;
            dma_state             <= EL_CSR_DMA_BODY;
            dma_to_request        <= dma_body_words;
            dma_to_consume        <= dma_body_words;
            dma_word_index        <= {COUNT_W{1'b0}};
          end
        end

        EL_CSR_DMA_BODY: begin
          if (dma_body_pop) begin
            dma_word_index <= dma_word_index + 1'b1;
            dma_to_consume <= dma_to_consume - 1'b1;
            if (dma_word_bad) dma_bad_read <= 1'b1;
            if (dma_to_consume == {{(COUNT_W - 1) {1'b0}}, 1'b1}) dma_state <= EL_CSR_DMA_FINISH;
          end
        end

        default: begin
          // finish: the read stream is drained before the next load
          if (dma_to_request == {COUNT_W{1'b0}} && !dma_buf_valid &&
              dma_credit == EL_CSR_DMA_BUFFER[6:0]) begin
            dma_state <= EL_CSR_DMA_IDLE;
            if (dma_bad_read) begin
              error_set <= 1'b1;
            end else begin
              done_set                 <= 1'b1;
              cur_gen                  <= dma_slot;
              gen_valid[dma_slot]      <= 1'b1;
              gen_ndfa[dma_slot*3+:3]  <= dma_dfas;
              dma_slot_base[dma_slot]  <= dma_base;
              dma_slot_words[dma_slot] <= dma_words;
            end
          end
        end
      endcase
    end
  end

  assign busy = (dma_state != EL_CSR_DMA_IDLE);

endmodule
