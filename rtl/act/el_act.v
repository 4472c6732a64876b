// ============================================================================
// el_act.v : match collection, rule actions and verdicts
// ============================================================================

`include "el_defs.vh"
`include "el_disp_defs.vh"
`include "el_act_defs.vh"

module el_act (
    input wire clk,
    input wire rst_n,

    // matches and finished packets
    input  wire                  dfa_valid,
    output wire                  dfa_ready,
    input  wire [EL_MATCH_W-1:0] dfa_match,
    input  wire                  disp_valid,
    output wire                  disp_ready,
    input  wire [ EL_DONE_W-1:0] disp_done,

    // verdicts
    output wire                    pbuf_valid,
    input  wire                    pbuf_ready,
    output wire [ EL_PKT_ID_W-1:0] pbuf_pkt,
    output wire [EL_VERDICT_W-1:0] pbuf_verdict,

    // drop record
    output wire                     fc_ctx_valid,
    input  wire                     fc_ctx_ready,
    output wire [    EL_FLOW_W-1:0] fc_ctx_flow,
    output wire [   EL_EPOCH_W-1:0] fc_ctx_epoch,
    output wire [EL_CTX_MASK_W-1:0] fc_ctx_mask,
    output wire [     EL_CTX_W-1:0] fc_ctx_data,

    // match reports
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,

    // flow handles filled by el_fcache
    input wire                 fill_valid,
    input wire [EL_FLOW_W-1:0] fill_flow,

    // action table load
    input  wire                 ald_valid,
    output wire                 ald_ready,
    input  wire [ EL_GEN_W-1:0] ald_gen,
    input  wire [          5:0] ald_addr,
    input  wire [EL_WORD_W-1:0] ald_data,

    output wire [3:0] cnt_inc,
    output wire       idle
);

  // ==========================================================================
  // Input selection
  // ==========================================================================
  // Matches go first: every match of a packet was accepted before its done
  // record arrived, so taking both in arrival order keeps them ahead. A
  // match is taken only while the pool has a group for it and for each
  // match in stages 1 and 2, and nothing is taken in the cycle a head
  // pointer is written.
  wire act_res_room;
  wire act_block_writing;
  reg act_load_turn;
  reg act_head_pending;
  reg [ACT_POOL_IDX_W:0] act_pool_free;
  wire act_is_match_s1;
  wire act_is_match_s2;
  wire [ACT_POOL_IDX_W:0] act_pool_claims = {{ACT_POOL_IDX_W{1'b0}}, act_is_match_s1} +
                                            {{ACT_POOL_IDX_W{1'b0}}, act_is_match_s2};
  wire act_pool_room = (act_pool_free > act_pool_claims);
  wire act_stall_load = ald_valid && act_load_turn;
  wire act_take_match = dfa_valid && !act_stall_load && act_pool_room && !act_head_pending;
  // A done record also waits while a block entry is written, which has the
  // port of the block epoch RAM.
  wire act_take_done = disp_valid && (!dfa_valid || !act_pool_room) && act_res_room &&
                       !act_head_pending && !act_block_writing;
  wire act_take = act_take_match || act_take_done;

  assign dfa_ready  = act_take_match;
  assign disp_ready = act_take_done;
  assign ald_ready  = !act_take_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_load_turn <= 1'b0;
    else if (ald_valid && dfa_valid) act_load_turn <= !act_load_turn;
  end

  wire [EL_PKT_ID_W-1:0] act_pkt_s0 = act_take_match ?
                                      dfa_match[EL_MATCH_PKT_LSB+:EL_PKT_ID_W] :
                                      disp_done[EL_DONE_PKT_LSB+:EL_PKT_ID_W];
  wire [EL_GEN_W-1:0] act_gen_s0 = dfa_match[EL_MATCH_GEN_LSB+:EL_GEN_W];
  wire [5:0] act_word_s0 = dfa_match[EL_MATCH_RULE_LSB+6+:6];

  // ==========================================================================
  // Action table
  // ==========================================================================
  wire [EL_WORD_W-1:0] act_action_word;

  el_ram_sp #(
      .WIDTH(EL_WORD_W),
      .DEPTH(ACT_ACTION_WORDS)
  ) u_action_ram (
      .clk  (clk),
      .en   (act_take_match || ald_valid),
      .we   (!act_take_match),
      .addr (act_take_match ? {act_gen_s0, act_word_s0} : {ald_gen, ald_addr}),
      .wdata(ald_data),
      .rdata(act_action_word)
  );

  // ==========================================================================
  // Head table
  // ==========================================================================
  // Group of each packet id, written when the packet's first match takes a
  // group. Entries are never cleared, so a head counts only when it lies in
  // the pool, its group is in use and the group names the packet as owner.
  reg  [   EL_PKT_ID_W-1:0] act_head_pkt;
  reg  [ACT_POOL_IDX_W-1:0] act_head_group;
  wire [ACT_POOL_IDX_W-1:0] act_head_rdata;

  el_ram_sp #(
      .WIDTH(ACT_POOL_IDX_W),
      .DEPTH(ACT_PACKETS)
  ) u_head_ram (
      .clk  (clk),
      .en   (act_take || act_head_pending),
      .we   (act_head_pending),
      .addr (act_head_pending ? act_head_pkt : act_pkt_s0),
      .wdata(act_head_group),
      .rdata(act_head_rdata)
  );

  // ==========================================================================
  // Stage 1: head pointer and group read
  // ==========================================================================
  reg                      act_valid_s1;
  reg                      act_done_s1;
  reg [    EL_MATCH_W-1:0] act_match_s1;
  reg [     EL_DONE_W-1:0] act_finish_s1;
  reg [   EL_PKT_ID_W-1:0] act_pkt_s1;
  reg                      act_alloc_last;
  reg [   EL_PKT_ID_W-1:0] act_alloc_last_pkt;
  reg [ACT_POOL_IDX_W-1:0] act_alloc_last_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_s1 <= 1'b0;
      act_done_s1  <= 1'b0;
    end else begin
      act_valid_s1 <= act_take;
      act_done_s1  <= act_take_done;
    end
  end

  assign act_is_match_s1 = act_valid_s1 && !act_done_s1;

  always @(posedge clk) begin
    if (act_take_match) act_match_s1 <= dfa_match;
    if (act_take_done) act_finish_s1 <= disp_done;
    if (act_take) act_pkt_s1 <= act_pkt_s0;
  end

  // A head read in the cycle of a group allocation is stale for that packet.
  // The head table is not cleared after reset, so an unwritten head can hold
  // any index, also one beyond the pool.
  wire act_alloc_hit_s1 = act_alloc_last && (act_alloc_last_pkt == act_pkt_s1);
  wire [ACT_POOL_IDX_W-1:0] act_group_s1 = act_alloc_hit_s1 ? act_alloc_last_group : act_head_rdata;
  wire act_range_s1 = (act_group_s1 <= ACT_POOL_LAST);

  wire [ACT_POOL_W-1:0] act_pool_rdata;
  wire act_pool_we;
  wire [ACT_POOL_IDX_W-1:0] act_pool_waddr;
  wire [ACT_POOL_W-1:0] act_pool_wdata;

  el_ram_1r1w #(
      .WIDTH(ACT_POOL_W),
      .DEPTH(ACT_POOL)
  ) u_pool_ram (
      .clk  (clk),
      .re   (act_valid_s1 && act_range_s1),
      .raddr(act_group_s1),
      .rdata(act_pool_rdata),
      .we   (act_pool_we),
      .waddr(act_pool_waddr),
      .wdata(act_pool_wdata)
  );

  // ==========================================================================
  // Stage 2 registers
  // ==========================================================================
  reg                       act_valid_s2;
  reg                       act_done_s2;
  reg  [    EL_MATCH_W-1:0] act_match_s2;
  reg  [     EL_DONE_W-1:0] act_finish_s2;
  reg  [   EL_PKT_ID_W-1:0] act_pkt_s2;
  reg  [ACT_POOL_IDX_W-1:0] act_group_s2;
  reg                       act_range_s2;
  reg  [               3:0] act_code_s2;
  reg                       act_same_s2;
  reg                       act_last_valid;
  reg  [ACT_POOL_IDX_W-1:0] act_last_group;
  reg                       act_last_used;
  reg  [    ACT_POOL_W-1:0] act_last_entry;

  wire [               5:0] act_rule_low_s1 = act_match_s1[EL_MATCH_RULE_LSB+:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_s2 <= 1'b0;
      act_done_s2  <= 1'b0;
      act_same_s2  <= 1'b0;
    end else begin
      act_valid_s2 <= act_valid_s1;
      act_done_s2  <= act_done_s1;
      // the op now in stage 2 is the last one when this op gets there
      act_same_s2  <= act_valid_s1 && act_valid_s2 && (act_pkt_s1 == act_pkt_s2);
    end
  end

  always @(posedge clk) begin
    if (act_valid_s1) begin
      act_match_s2  <= act_match_s1;
      act_finish_s2 <= act_finish_s1;
      act_pkt_s2    <= act_pkt_s1;
      act_group_s2  <= act_group_s1;
      act_range_s2  <= act_range_s1;
      act_code_s2   <= act_action_word[act_rule_low_s1*4+:4];
    end
  end

  // ==========================================================================
  // Block entries
  // ==========================================================================
  // A block verdict marks its flow handle with the frame's epoch, and a later
  // done record of that handle and epoch is dropped as blocked. el_disp sends
  // the done records of one flow in order, and a flow stays cached while any
  // of its frames is on its way, so the handle names the flow until el_fcache
  // fills it again, which clears the entry.
  reg  [ACT_HANDLES-1:0] act_block_valid;
  wire [ EL_EPOCH_W-1:0] act_block_rdata;
  reg  [ EL_EPOCH_W-1:0] act_block_epoch_s2;
  wire                   act_block_set_s2;
  wire [  EL_FLOW_W-1:0] act_flow_s2 = act_finish_s2[EL_DONE_FLOW_LSB+:EL_FLOW_W];
  wire [ EL_EPOCH_W-1:0] act_epoch_s2 = act_finish_s2[EL_DONE_EPOCH_LSB+:EL_EPOCH_W];
  reg  [            1:0] act_set_valid;
  reg  [  EL_FLOW_W-1:0] act_set_flow0;
  reg  [ EL_EPOCH_W-1:0] act_set_epoch0;
  reg  [  EL_FLOW_W-1:0] act_set_flow1;
  reg  [ EL_EPOCH_W-1:0] act_set_epoch1;

  // An entry set in stage 2 is written from the set registers a cycle later.
  assign act_block_writing = act_set_valid[0];

  el_ram_sp #(
      .WIDTH(EL_EPOCH_W),
      .DEPTH(ACT_HANDLES)
  ) u_block_ram (
      .clk  (clk),
      .en   (act_take_done || act_block_writing),
      .we   (act_block_writing),
      .addr (act_block_writing ? act_set_flow0 : disp_done[EL_DONE_FLOW_LSB+:EL_FLOW_W]),
      .wdata(act_set_epoch0),
      .rdata(act_block_rdata)
  );

  always @(posedge clk) begin
    if (act_valid_s1) act_block_epoch_s2 <= act_block_rdata;
    act_set_flow0  <= act_flow_s2;
    act_set_epoch0 <= act_epoch_s2;
    act_set_flow1  <= act_set_flow0;
    act_set_epoch1 <= act_set_epoch0;
  end

  // An entry set in the two cycles before a done record reaches stage 2 is
  // not in its read data and is taken from the set registers instead.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_block_valid <= {ACT_HANDLES{1'b0}};
      act_set_valid   <= 2'b00;
    end else begin
      if (fill_valid) act_block_valid[fill_flow] <= 1'b0;
      if (act_block_set_s2) act_block_valid[act_flow_s2] <= 1'b1;
      act_set_valid <= {act_set_valid[0], act_block_set_s2};
    end
  end

  wire act_set_hit0 = act_set_valid[0] && (act_set_flow0 == act_flow_s2);
  wire act_set_hit1 = act_set_valid[1] && (act_set_flow1 == act_flow_s2);
  wire [EL_EPOCH_W-1:0] act_entry_epoch_s2 = act_set_hit0 ? act_set_epoch0 :
                                             act_set_hit1 ? act_set_epoch1 : act_block_epoch_s2;

  // ==========================================================================
  // Stage 2: group state with forwarding
  // ==========================================================================
  // Group in-use flags and the free group with the lowest index
  reg [ACT_POOL-1:0] act_used;
  reg [ACT_POOL_IDX_W-1:0] act_free_group;
  integer free_index;

  always @(*) begin
    act_free_group = ACT_POOL_LAST;
    for (free_index = ACT_POOL - 1; free_index >= 0; free_index = free_index - 1) begin
      if (!act_used[free_index]) act_free_group = free_index[ACT_POOL_IDX_W-1:0];
    end
  end

  // The op before wrote its group in the cycle this op read it, and a later
  // op of the same packet follows its group choice.
  wire [ACT_POOL_IDX_W-1:0] act_group_now = act_same_s2 ? act_last_group : act_group_s2;
  wire act_entry_fwd = act_last_valid && (act_last_group == act_group_now);
  wire [ACT_POOL_W-1:0] act_group_entry = act_entry_fwd ? act_last_entry : act_pool_rdata;
  wire act_group_used = act_same_s2 ? act_last_used : (act_range_s2 && act_used[act_group_s2]);
  wire act_owned = act_group_used &&
                   (act_group_entry[ACT_POOL_OWNER_LSB+:EL_PKT_ID_W] == act_pkt_s2);
  wire [ACT_ENT_W-1:0] act_old_s2 = act_owned ? act_group_entry[0+:ACT_ENT_W] : {ACT_ENT_W{1'b0}};

  assign act_is_match_s2 = act_valid_s2 && !act_done_s2;
  wire act_is_done_s2 = act_valid_s2 && act_done_s2;
  wire act_blocked_s2 = act_is_done_s2 && act_block_valid[act_flow_s2] &&
                        (act_entry_epoch_s2 == act_epoch_s2);
  // The SYN that starts the next connection while the block verdict was on
  // its way is dropped behind the block as well
  wire act_behind_s2 = act_is_done_s2 && act_finish_s2[EL_DONE_START_LSB] &&
                       act_block_valid[act_flow_s2] &&
                       (act_entry_epoch_s2 + 1'b1 == act_epoch_s2);
  wire act_alloc_s2 = act_is_match_s2 && !act_owned;
  wire act_free_s2 = act_is_done_s2 && act_owned;
  wire [ACT_POOL_IDX_W-1:0] act_target_s2 = act_alloc_s2 ? act_free_group : act_group_now;

  // ==========================================================================
  // Insertion of a match
  // ==========================================================================
  wire [EL_RULE_W-1:0] act_rule_s2 = act_match_s2[EL_MATCH_RULE_LSB+:EL_RULE_W];
  wire [31:0] act_soff_s2 = act_match_s2[EL_MATCH_SOFF_LSB+:32];
  wire [1:0] act_dfa_s2 = act_match_s2[EL_MATCH_DFA_LSB+:EL_DFA_IDX_W];
  wire [1:0] act_sev_s2 = (act_code_s2 == EL_ACTION_BLOCK) ? ACT_SEV_BLOCK :
                          (act_code_s2 == EL_ACTION_DROP) ? ACT_SEV_DROP : ACT_SEV_REPORT;
  wire [ACT_REP_W-1:0] act_new_rep = {act_dfa_s2, act_soff_s2, act_rule_s2};

  wire [ACT_ENT_COUNT_W-1:0] act_count_old = act_old_s2[ACT_ENT_COUNT_LSB+:ACT_ENT_COUNT_W];
  wire [ACT_ENT_SEV_W-1:0] act_sev_old = act_old_s2[ACT_ENT_SEV_LSB+:ACT_ENT_SEV_W];
  wire [ACT_ENT_COUNT_W-1:0] act_count_new = (&act_count_old) ? act_count_old :
                                                                act_count_old + 1'b1;
  wire [ACT_ENT_SEV_W-1:0] act_sev_new = (act_sev_s2 > act_sev_old) ? act_sev_s2 : act_sev_old;
  assign act_block_set_s2 = act_is_done_s2 && !act_blocked_s2 && !act_behind_s2 &&
                            (act_sev_old == ACT_SEV_BLOCK);

  // The offsets of one frame lie within 2,048 bytes of each other, so their
  // low 12 bits order them in serial arithmetic.
  function act_serial_less;
    input [11:0] offset_a;
    input [11:0] offset_b;
    input [13:0] tie_a;
    input [13:0] tie_b;
    reg [11:0] difference;
    begin
      difference = offset_a - offset_b;
      if (difference == 12'd0) act_serial_less = (tie_a < tie_b);
      else act_serial_less = difference[11];
    end
  endfunction

  // A report sorts before a stored one when its offset is earlier (serial
  // arithmetic) or equal with a lower DFA index and rule id.
  reg [ACT_REPORTS-1:0] act_before;
  reg [ACT_REP_W-1:0] act_rep_old[0:ACT_REPORTS-1];
  reg [ACT_REP_W-1:0] act_rep_new[0:ACT_REPORTS-1];
  integer ri;

  always @(*) begin
    for (ri = 0; ri < ACT_REPORTS; ri = ri + 1) begin
      act_rep_old[ri] = act_old_s2[ACT_ENT_REP_LSB+ri*ACT_REP_W+:ACT_REP_W];
      if (ri >= act_count_old) begin
        act_before[ri] = 1'b1;
      end else begin
        act_before[ri] = act_serial_less(
          act_soff_s2[11:0],
          act_rep_old[ri][ACT_REP_SOFF_LSB+:12],
          {
            act_dfa_s2, act_rule_s2
          },
          {
            act_rep_old[ri][ACT_REP_DFA_LSB+:2], act_rep_old[ri][ACT_REP_RULE_LSB+:EL_RULE_W]
          }
        );
      end
    end
    // the list stays sorted, so the new report lands at the first slot it
    // sorts before and the rest shift up
    for (ri = 0; ri < ACT_REPORTS; ri = ri + 1) begin
      if (!act_before[ri]) act_rep_new[ri] = act_rep_old[ri];
      else if (ri == 0 || !act_before[ri-1]) act_rep_new[ri] = act_new_rep;
      else act_rep_new[ri] = act_rep_old[ri-1];
    end
  end

  wire [ACT_POOL_W-1:0] act_match_entry = {
    act_pkt_s2,
    act_rep_new[3],
    act_rep_new[2],
    act_rep_new[1],
    act_rep_new[0],
    act_sev_new,
    act_count_new
  };

  // ==========================================================================
  // Group write, allocation and release
  // ==========================================================================
  assign act_pool_we    = act_is_match_s2;
  assign act_pool_waddr = act_target_s2;
  assign act_pool_wdata = act_match_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_used         <= {ACT_POOL{1'b0}};
      act_pool_free    <= ACT_POOL_COUNT;
      act_head_pending <= 1'b0;
      act_alloc_last   <= 1'b0;
      act_last_valid   <= 1'b0;
      act_last_used    <= 1'b0;
    end else begin
      if (act_alloc_s2) begin
        act_used[act_free_group] <= 1'b1;
      end else if (act_free_s2) begin
        act_used[act_group_now] <= 1'b0;
      end
      act_pool_free <= act_pool_free - {{ACT_POOL_IDX_W{1'b0}}, act_alloc_s2} +
                       {{ACT_POOL_IDX_W{1'b0}}, act_free_s2};
      act_head_pending <= act_alloc_s2;
      act_alloc_last <= act_alloc_s2;
      act_last_valid <= act_valid_s2;
      act_last_used <= act_is_match_s2;
    end
  end

  always @(posedge clk) begin
    if (act_alloc_s2) begin
      act_head_pkt         <= act_pkt_s2;
      act_head_group       <= act_free_group;
      act_alloc_last_pkt   <= act_pkt_s2;
      act_alloc_last_group <= act_free_group;
    end
    if (act_valid_s2) begin
      act_last_group <= act_target_s2;
      act_last_entry <= act_is_match_s2 ? act_match_entry : act_group_entry;
    end
  end

  // ==========================================================================
  // Result queue
  // ==========================================================================
  wire                 act_res_valid;
  wire                 act_res_pop;
  wire [ACT_RES_W-1:0] act_res;
  wire                 act_res_in_ready;
  wire [          2:0] act_res_count;

  // The queue is entered only from stage 2; a done is taken only while there
  // is a place for it and for each done in stages 1 and 2.
  assign act_res_room = ({1'b0, act_res_count} + {3'd0, act_valid_s1 && act_done_s1} +
                         {3'd0, act_is_done_s2}) < 4'd4;

  el_fifo #(
      .WIDTH(ACT_RES_W),
      .DEPTH(ACT_RESULTS)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(act_is_done_s2),
      .in_ready(act_res_in_ready),
      .in_data({
        act_old_s2,
        act_behind_s2,
        act_blocked_s2,
        act_finish_s2[EL_DONE_EPOCH_LSB+:EL_EPOCH_W],
        act_finish_s2[EL_DONE_SEQ_LSB+:32],
        act_finish_s2[EL_DONE_SLOT_LSB+:EL_SLOT_W],
        act_finish_s2[EL_DONE_GEN_LSB+:EL_GEN_W],
        act_finish_s2[EL_DONE_DIR_LSB],
        act_finish_s2[EL_DONE_FLOW_LSB+:EL_FLOW_W],
        act_finish_s2[EL_DONE_PKT_LSB+:EL_PKT_ID_W]
      }),
      .out_valid(act_res_valid),
      .out_ready(act_res_pop),
      .out_data(act_res),
      .count(act_res_count)
  );

  // ==========================================================================
  // Verdict sequencer
  // ==========================================================================
  // Per packet: drop record first (so later packets of the flow are
  // dropped by flow tracking), then the verdict, then up to four reports.
  reg [1:0] act_seq;
  reg [2:0] act_report_index;

  wire [EL_PKT_ID_W-1:0] res_pkt = act_res[ACT_RES_PKT_LSB+:EL_PKT_ID_W];
  wire [EL_FLOW_W-1:0] res_flow = act_res[ACT_RES_FLOW_LSB+:EL_FLOW_W];
  wire res_dir = act_res[ACT_RES_DIR_LSB];
  wire [EL_GEN_W-1:0] res_gen = act_res[ACT_RES_GEN_LSB+:EL_GEN_W];
  wire [EL_SLOT_W-1:0] res_slot = act_res[ACT_RES_SLOT_LSB+:EL_SLOT_W];
  wire [ACT_ENT_W-1:0] res_entry = act_res[ACT_RES_ENT_LSB+:ACT_ENT_W];
  wire [31:0] res_seq = act_res[ACT_RES_SEQ_LSB+:32];
  wire [EL_EPOCH_W-1:0] res_epoch = act_res[ACT_RES_EPOCH_LSB+:EL_EPOCH_W];
  wire [ACT_ENT_COUNT_W-1:0] res_count = res_entry[ACT_ENT_COUNT_LSB+:ACT_ENT_COUNT_W];
  wire [ACT_ENT_SEV_W-1:0] res_sev = res_entry[ACT_ENT_SEV_LSB+:ACT_ENT_SEV_W];
  wire res_blocked = act_res[ACT_RES_BLOCKED];
  wire res_behind = act_res[ACT_RES_BEHIND];
  wire res_silent = res_blocked || res_behind;
  wire res_more = (res_count > ACT_REPORT_COUNT);
  wire [2:0] res_reports = res_silent ? 3'd0 : res_more ? 3'd4 : res_count[2:0];
  wire res_block = (res_sev == ACT_SEV_BLOCK) && !res_behind;
  wire res_drop = !res_blocked && (res_behind || (res_sev != ACT_SEV_REPORT));
  wire [ACT_REP_W-1:0] res_rep = res_entry[ACT_ENT_REP_LSB+act_report_index[1:0]*ACT_REP_W+:
                                           ACT_REP_W];

  wire act_ctx_fire = fc_ctx_valid && fc_ctx_ready;
  wire act_verdict_fire = pbuf_valid && pbuf_ready;
  wire act_report_fire = evq_valid && evq_ready;
  wire act_last_report = (act_report_index + 1'b1 >= res_reports);

  assign act_res_pop = act_res_valid &&
                       ((act_seq == ACT_SEQ_VERDICT && act_verdict_fire && res_reports == 3'd0) ||
                        (act_seq == ACT_SEQ_REPORT && act_report_fire && act_last_report));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_seq          <= ACT_SEQ_CTX;
      act_report_index <= 3'd0;
    end else if (act_res_valid) begin
      case (act_seq)
        ACT_SEQ_CTX: begin
          if (!res_drop || act_ctx_fire) act_seq <= ACT_SEQ_VERDICT;
        end
        ACT_SEQ_VERDICT: begin
          if (act_verdict_fire) begin
            act_seq          <= (res_reports == 3'd0) ? ACT_SEQ_CTX : ACT_SEQ_REPORT;
            act_report_index <= 3'd0;
          end
        end
        default: begin
          if (act_report_fire) begin
            if (act_last_report) begin
              act_seq          <= ACT_SEQ_CTX;
              act_report_index <= 3'd0;
            end else begin
              act_report_index <= act_report_index + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // drop record
  // A drop or block sets the direction's rule-drop bit and offers the frame's
  // first scanned sequence number as the direction's DROPSEQ. el_fcache sets
  // the bits without clearing others, keeps an earlier DROPSEQ, and discards
  // the record when the context has moved to another connection epoch. A SYN
  // dropped behind a block marks its payload in its own connection the same
  // way, without the blocked bit, so a retransmission of it is dropped.

  wire [7:0] act_byte_value = ({7'd0, res_block} << EL_CTXA_BLOCKED) |
                              ({7'd0, 1'b1} << (res_dir ? EL_CTXA_DROPV1 : EL_CTXA_DROPV0));
  wire [5:0] act_drop_byte = res_dir ? ACT_DROP1_BYTE[5:0] : ACT_DROP0_BYTE[5:0];

  assign fc_ctx_valid = act_res_valid && (act_seq == ACT_SEQ_CTX) && res_drop;
  assign fc_ctx_flow = res_flow;
  assign fc_ctx_epoch = res_epoch;
  assign fc_ctx_mask = ({{(EL_CTX_MASK_W - 1) {1'b0}}, 1'b1} << ACT_CTX_BYTE) |
                       ({{(EL_CTX_MASK_W - 4) {1'b0}}, 4'hF} << act_drop_byte);
  assign fc_ctx_data = ({{(EL_CTX_W - 8) {1'b0}}, act_byte_value} << EL_CTX_ACT_LSB) |
                       ({{(EL_CTX_W - 32) {1'b0}}, res_seq} << {act_drop_byte, 3'd0});

  // verdict
  assign pbuf_valid = act_res_valid && (act_seq == ACT_SEQ_VERDICT);
  assign pbuf_pkt = res_pkt;
  assign pbuf_verdict = res_silent ? EL_VERDICT_DROP : res_block ? EL_VERDICT_BLOCK :
                        (res_sev == ACT_SEV_DROP) ? EL_VERDICT_DROP : EL_VERDICT_FWD;

  // reports
  reg [EL_EVENT_W-1:0] act_report;

  always @(*) begin
    act_report = {EL_EVENT_W{1'b0}};
    act_report[EL_EV_TYPE_LSB+:8] = EL_EVT_MATCH;
    act_report[EL_EV_FLAGS_LSB+EL_EVF_DIR] = res_dir;
    act_report[EL_EV_FLAGS_LSB+EL_EVF_OVERFLOW] = (act_report_index == 3'd3) && res_more;
    act_report[EL_EV_FLAGS_LSB+EL_EVF_GEN] = res_gen;
    act_report[EL_EV_FLAGS_LSB+EL_EVF_DROPPED] = (res_sev != ACT_SEV_REPORT);
    act_report[EL_EV_RULE_LSB+:EL_RULE_W] = res_rep[ACT_REP_RULE_LSB+:EL_RULE_W];
    act_report[EL_EV_SLOT_LSB+:EL_SLOT_W] = res_slot;
    act_report[EL_EV_OFFSET_LSB+:32] = res_rep[ACT_REP_SOFF_LSB+:32];
    act_report[EL_EV_AUX_LSB+:2] = res_rep[ACT_REP_DFA_LSB+:2];
  end

  assign evq_valid = act_res_valid && (act_seq == ACT_SEQ_REPORT);
  assign evq_event = act_report;

  // ==========================================================================
  // Counters and idle
  // ==========================================================================
  // MATCHES
  // A frame's matches are counted at its verdict, unless it is dropped as
  // blocked, and the sum leaves at up to three a cycle. Matches enter at one
  // a cycle, so the amount owed stays below one frame's count plus the
  // matches of the frames in the unit.
  reg [ACT_OWED_W-1:0] act_owed;
  wire [1:0] act_owed_out = (act_owed > 3) ? 2'd3 : act_owed[1:0];
  wire [ACT_OWED_W-1:0] act_owed_add = (act_verdict_fire && !res_silent) ?
                                       {{(ACT_OWED_W - ACT_ENT_COUNT_W) {1'b0}}, res_count} :
                                       {ACT_OWED_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_owed <= {ACT_OWED_W{1'b0}};
    else act_owed <= act_owed - {{(ACT_OWED_W - 2) {1'b0}}, act_owed_out} + act_owed_add;
  end

  assign cnt_inc[1:0] = act_owed_out;
  assign cnt_inc[2] = act_verdict_fire && !res_silent && (res_sev != ACT_SEV_REPORT);
  assign cnt_inc[3] = act_verdict_fire && res_silent;
  assign idle = !act_valid_s1 && !act_valid_s2 && !act_head_pending && !act_res_valid &&
                !dfa_valid && !disp_valid && (act_owed == {ACT_OWED_W{1'b0}});

  // stage fields not used by every record kind
  /* verilator lint_off UNUSEDSIGNAL */
  wire act_unused = ^{act_res_in_ready, act_match_s2, act_finish_s2, act_group_entry};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
