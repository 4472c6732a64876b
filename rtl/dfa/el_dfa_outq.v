// ============================================================================
// el_dfa_outq.v : engine output queue for matches and records
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa_outq #(
    parameter integer CONTEXTS = 4,
    parameter integer DEPTH    = EL_DFA_QUEUE
) (
    input wire clk,
    input wire rst_n,

    // match-list words, one reserved entry each
    input  wire                      match_push,
    input  wire [ EL_IMG_WORD_W-1:0] match_word,
    input  wire [EL_DFA_MINFO_W-1:0] match_info,
    input  wire [      CONTEXTS-1:0] credit_req,
    output reg  [      CONTEXTS-1:0] credit_grant,

    // end and leave records
    output wire                     rec_room,
    input  wire                     rec_push,
    input  wire [EL_IMG_WORD_W-1:0] rec_data,

    // serialized outputs
    output wire                  match_valid,
    output wire [EL_MATCH_W-1:0] match,
    input  wire                  match_take,
    input  wire                  match_busy,
    output wire                  end_valid,
    output wire [  EL_END_W-1:0] end_rec,
    input  wire                  end_take,
    output wire                  empty
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] COUNT_DEPTH = DEPTH[COUNT_W-1:0];

  // ==========================================================================
  // Queue
  // ==========================================================================
  // Room is kept by credits and checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  queue_out_valid;
  wire                  queue_pop;
  wire [EL_DFA_Q_W-1:0] queue_in_data;
  wire [EL_DFA_Q_W-1:0] queue_out_data;
  wire [   COUNT_W-1:0] queue_count;

  assign queue_in_data = match_push ? {1'b1, match_info, match_word} :
      {1'b0, {EL_DFA_MINFO_W{1'b0}}, rec_data};

  el_fifo #(
      .WIDTH(EL_DFA_Q_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (match_push || rec_push),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Every match-list read holds a reserved entry, so its word is never
  // refused. Records take unreserved room when no match word arrives.
  reg  [ COUNT_W-1:0] queue_reserved;
  wire [ COUNT_W-1:0] queue_used = queue_count + queue_reserved;
  wire                queue_avail = (queue_used < COUNT_DEPTH);
  wire                credit_any = |credit_req;
  wire                credit_go = queue_avail && !rec_push && credit_any;
  wire [CONTEXTS-1:0] credit_pick;

  el_rr_arb #(
      .N(CONTEXTS)
  ) u_credit_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (credit_req),
      .grant (credit_pick),
      .accept(credit_go)
  );

  always @(*) begin
    credit_grant = credit_go ? credit_pick : {CONTEXTS{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_reserved <= {COUNT_W{1'b0}};
    end else begin
      queue_reserved <= queue_reserved + {{(COUNT_W - 1) {1'b0}}, credit_go} -
          {{(COUNT_W - 1) {1'b0}}, match_push};
    end
  end

  assign rec_room = queue_avail && !match_push;

  // ==========================================================================
  // Serializer
  // ==========================================================================
  wire [EL_IMG_WORD_W-1:0] head_data = queue_out_data[EL_DFA_Q_DATA_LSB+:EL_IMG_WORD_W];
  wire [EL_DFA_MINFO_W-1:0] head_info = queue_out_data[EL_DFA_Q_INFO_LSB+:EL_DFA_MINFO_W];
  wire head_match = queue_out_valid && queue_out_data[EL_DFA_Q_MATCH];
  wire head_rec = queue_out_valid && !queue_out_data[EL_DFA_Q_MATCH];
  wire head_has_end = head_data[EL_DFA_REC_HAS_END];
  wire head_has_leave = head_data[EL_DFA_REC_HAS_LEAVE];

  reg [3:0] ser_entry;
  reg ser_end_sent;

  wire [EL_IMG_MATCH_W-1:0] ser_match_entry = head_data[ser_entry*EL_IMG_MATCH_W+:EL_IMG_MATCH_W];
  wire ser_match_last = ser_match_entry[EL_IMG_MATCH_LAST] || (ser_entry == EL_DFA_MATCH_ENTRY_LAST);
  wire ser_end_now = head_has_end && !ser_end_sent;

  assign queue_pop = (match_take && ser_match_last) ||
      (end_take && !(ser_end_now && head_has_leave));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_entry    <= 4'd0;
      ser_end_sent <= 1'b0;
    end else begin
      if (match_take) begin
        ser_entry <= ser_match_last ? 4'd0 : ser_entry + 4'd1;
      end
      if (end_take) begin
        ser_end_sent <= ser_end_now && head_has_leave;
      end
    end
  end

  // ==========================================================================
  // Output records
  // ==========================================================================
  assign match_valid = head_match;
  assign match[EL_MATCH_PKT_LSB+:EL_PKT_ID_W] = head_info[EL_DFA_MINFO_PKT_LSB+:EL_PKT_ID_W];
  assign match[EL_MATCH_FLOW_LSB+:EL_FLOW_W] = head_info[EL_DFA_MINFO_FLOW_LSB+:EL_FLOW_W];
  assign match[EL_MATCH_DIR_LSB] = head_info[EL_DFA_MINFO_DIR_LSB];
  assign match[EL_MATCH_DFA_LSB+:EL_DFA_IDX_W] = head_info[EL_DFA_MINFO_DFA_LSB+:EL_DFA_IDX_W];
  assign match[EL_MATCH_GEN_LSB+:EL_GEN_W] = head_info[EL_DFA_MINFO_GEN_LSB+:EL_GEN_W];
  assign match[EL_MATCH_RULE_LSB+:EL_RULE_W] = ser_match_entry[EL_IMG_MATCH_RULE_LSB+:EL_RULE_W];
  assign match[EL_MATCH_SOFF_LSB+:32] = head_info[EL_DFA_MINFO_SOFF_LSB+:32];

  // A job end waits until its matches have left the merge register
  assign end_valid = head_rec && (ser_end_now ? !match_busy : head_has_leave);
  assign end_rec = ser_end_now ? head_data[EL_DFA_REC_END_LSB+:EL_END_W] :
      head_data[EL_DFA_REC_LEAVE_LSB+:EL_END_W];

  assign empty = !queue_out_valid && (queue_reserved == {COUNT_W{1'b0}});

endmodule
