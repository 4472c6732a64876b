// ============================================================================
// el_dfa_chk.sv : dFA engine ports, queues and invariants
// ============================================================================

// The unit's checkers share this file
/* verilator lint_off DECLFILENAME */

// ============================================================================
// Top-level ports
// ============================================================================
module el_dfa_chk #(
    parameter int ENGINES = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [         ENGINES-1:0] job_valid,
    input logic [         ENGINES-1:0] job_ready,
    input logic [ENGINES*EL_JOB_W-1:0] job,
    input logic                        end_valid,
    input logic                        end_ready,
    input logic [        EL_END_W-1:0] end_rec,
    input logic                        match_valid,
    input logic                        match_ready,
    input logic [      EL_MATCH_W-1:0] match,
    input logic                        pbuf_rd_valid,
    input logic                        pbuf_rd_ready,
    input logic [       EL_CELL_W-1:0] pbuf_rd_cell,
    input logic                        pbuf_rd_word,
    input logic [    EL_PRD_TAG_W-1:0] pbuf_rd_tag,
    input logic                        pbuf_rsp_valid,
    input logic [    EL_PRD_TAG_W-1:0] pbuf_rsp_tag,
    input logic                        rld_valid,
    input logic                        rld_ready,
    input logic                        rld_target,
    input logic [  EL_RULE_ADDR_W-1:0] rld_addr,
    input logic [                 4:0] cnt_bytes,
    input logic                        idle
);

  // Handshakes
  el_hs_chk #(
      .WIDTH(EL_END_W)
  ) u_end_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (end_valid),
      .ready  (end_ready),
      .payload(end_rec)
  );

  el_hs_chk #(
      .WIDTH(EL_MATCH_W)
  ) u_match_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (match_valid),
      .ready  (match_ready),
      .payload(match)
  );

  el_hs_chk #(
      .WIDTH(EL_CELL_W + 1 + EL_PRD_TAG_W)
  ) u_pbuf_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pbuf_rd_valid),
      .ready  (pbuf_rd_ready),
      .payload({pbuf_rd_cell, pbuf_rd_word, pbuf_rd_tag})
  );

  // Job ports: each engine's offer held until taken. A leave of the job's
  // own stream may patch the start state and its valid bit of a staged job
  // while it is offered (el_disp unit document), so only those bits may move.
  localparam logic [EL_JOB_W-1:0] JOB_PATCH =
      (EL_JOB_W'({EL_STATE_W{1'b1}}) << EL_JOB_STATE_LSB) | (EL_JOB_W'(1) << EL_JOB_SVALID_LSB);

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_job
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[engine] && !job_ready[engine] |=> job_valid[engine] && $stable(
        job[engine*EL_JOB_W+:EL_JOB_W] & ~JOB_PATCH
    ))
    else $error("el_dfa_chk: job of engine %0d changed while stalled in %m", engine);
  end

  // Rule-load port
  assert property (@(posedge clk) disable iff (!rst_n)
      rld_valid && !rld_ready |=> rld_valid && $stable(
      {rld_target, rld_addr}
  ))
  else $error("el_dfa_chk: rule load changed while stalled in %m");

  assert property (@(posedge clk) disable iff (!rst_n) rld_valid && rld_target |-> rld_ready)
  else $error("el_dfa_chk: header write refused in %m");

  // Nothing accepted in reset, nothing offered by an idle unit. A flop keeps
  // its random start value in simulation until the first reset edge or the
  // first clock in reset reaches it, so the reset check starts after that.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) reset_seen && !rst_n |-> (job_ready == '0) && !rld_ready)
  else $error("el_dfa_chk: port ready in reset in %m");

  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !end_valid && !match_valid && !pbuf_rd_valid && (cnt_bytes == '0))
  else $error("el_dfa_chk: idle unit offers work in %m");

  assert property (@(posedge clk) disable iff (!rst_n) int'(cnt_bytes) <= ENGINES)
  else $error("el_dfa_chk: byte count above the engine count in %m");

  // Payload reads answered in request order: one response per request
  int reads_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + int'(pbuf_rd_valid && pbuf_rd_ready) - int'(pbuf_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pbuf_rsp_valid |-> !$isunknown(pbuf_rsp_tag))
  else $error("el_dfa_chk: payload response tag unknown in %m");

  assert property (@(posedge clk) disable iff (!rst_n) pbuf_rsp_valid |-> reads_open > 0)
  else $error("el_dfa_chk: payload response without request in %m");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> reads_open == 0)
  else $error("el_dfa_chk: idle with payload reads open in %m");

endmodule

// ============================================================================
// Engine pipeline and queue
// ============================================================================
module el_dfa_engine_chk #(
    parameter int CONTEXTS = 4,
    parameter int SLOT_W   = $clog2(EL_DFA_HDRS)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          job_valid,
    input logic                          job_ready,
    input logic [            SLOT_W-1:0] job_slot,
    input logic                          root_any,
    input logic [            SLOT_W-1:0] root_rslot,
    input logic                          root_we,
    input logic [EL_DFA_ROOT_ADDR_W-1:0] root_waddr,
    input logic                          root_we_s1,
    input logic [EL_DFA_ROOT_ADDR_W-1:0] root_waddr_s1,
    input logic                          a_valid,
    input logic                          a_hit,
    input logic [                   2:0] a_kind,
    input logic                          rm_valid,
    input logic                          rm_grant,
    input logic                          x_valid,
    input logic                          d_valid,
    input logic [          CONTEXTS-1:0] ctx_req_valid,
    input logic [          CONTEXTS-1:0] ctx_req_take,
    input logic [          CONTEXTS-1:0] ctx_ret,
    input logic [          CONTEXTS-1:0] ctx_fresh_valid,
    input logic [          CONTEXTS-1:0] ctx_credit_grant,
    input logic [          CONTEXTS-1:0] ctx_root_want,
    input logic [          CONTEXTS-1:0] ctx_root_urgent,
    input logic [          CONTEXTS-1:0] ctx_root_grant,
    input logic                          idle
);

  // Root writes: registered once, and never met by a job or read of their slot
  localparam int SLOT_LSB = EL_DFA_ROOT_ADDR_W - SLOT_W;

  assert property (@(posedge clk) disable iff (!rst_n)
      root_we |=> root_we_s1 && (root_waddr_s1 == $past(
      root_waddr
  )))
  else $error("el_dfa_engine_chk: root write lost in its register in %m");

  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_ready |-> !(root_we && (root_waddr[SLOT_LSB+:SLOT_W] == job_slot)) &&
          !(root_we_s1 && (root_waddr_s1[SLOT_LSB+:SLOT_W] == job_slot)))
  else $error("el_dfa_engine_chk: job taken while its root row is written in %m");

  assert property (@(posedge clk) disable iff (!rst_n)
      root_any && root_we_s1 |-> root_rslot != root_waddr_s1[SLOT_LSB+:SLOT_W])
  else $error("el_dfa_engine_chk: root store read of a slot being written in %m");

  // One root store read a cycle, to a context that asks, waiting ones first
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_root_grant))
  else $error("el_dfa_engine_chk: two root store reads in one cycle in %m");

  assert property (@(posedge clk) disable iff (!rst_n) (ctx_root_grant & ~ctx_root_want) == '0)
  else $error("el_dfa_engine_chk: root store read for a context that did not ask in %m");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (ctx_root_urgent != '0) |-> ((ctx_root_grant & ctx_root_urgent) != '0))
  else $error("el_dfa_engine_chk: a waiting context lost the root store read in %m");

  // One rule-memory request per cycle, grants only for offered requests
  assert property (@(posedge clk) disable iff (!rst_n) rm_grant |-> a_valid)
  else $error("el_dfa_engine_chk: grant without request in %m");

  // A held-word request is an entry lookup served without a bank
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && a_hit |-> (a_kind == EL_DFA_KIND_ENTRY) && !rm_valid && (ctx_ret == '0))
  else $error("el_dfa_engine_chk: held-word request left the engine in %m");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_req_take))
  else $error("el_dfa_engine_chk: two requests taken in %m");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_fresh_valid))
  else $error("el_dfa_engine_chk: two response-stage requests in %m");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_ret))
  else $error("el_dfa_engine_chk: two refusals in %m");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_credit_grant))
  else $error("el_dfa_engine_chk: two credits in %m");

  // A refused request returns to a context with no waiting request
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_ret & ctx_req_valid) == '0)
  else $error("el_dfa_engine_chk: refused request meets a waiting one in %m");

  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> $past(x_valid))
  else $error("el_dfa_engine_chk: response without read in %m");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !a_valid && !x_valid && !d_valid)
  else $error("el_dfa_engine_chk: idle engine with reads in flight in %m");

endmodule

// ============================================================================
// Context
// ============================================================================
module el_dfa_ctx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] ctx_phase,
    input logic [1:0] ctx_need,
    input logic       ctx_req_valid,
    input logic       d_valid,
    input logic       start_valid,
    input logic       finish,
    input logic [1:0] fetch_outstanding,
    input logic [1:0] slot_valid,
    input logic [1:0] slot_pending,
    input logic       rsp_valid,
    input logic       rsp_skip,
    input logic       rsp_slot,
    input logic       lookup_bypass,
    input logic       bypass_root,
    input logic       lookup_side,
    input logic       pf_flag,
    input logic       ctx_root_ok
);

  // A lookup that takes the start index has it for its byte
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lookup_bypass && bypass_root) || (lookup_side && pf_flag) |-> ctx_root_ok)
  else $error("el_dfa_ctx_chk: lookup without its start index in %m");

  // Jobs start on free contexts and finish from the done phase
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> ctx_phase == EL_DFA_PHASE_FREE)
  else $error("el_dfa_ctx_chk: start on a busy context in %m");

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> ctx_phase == EL_DFA_PHASE_DONE)
  else $error("el_dfa_ctx_chk: finish before done in %m");

  // A done context holds no read of any kind
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_phase == EL_DFA_PHASE_DONE |-> !ctx_req_valid && (fetch_outstanding == 2'd0) &&
          (slot_pending == 2'b00))
  else $error("el_dfa_ctx_chk: done context with reads open in %m");

  // One rule-memory read per context: a waiting request excludes a pending need
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_req_valid |-> ctx_need == EL_DFA_NEED_NONE)
  else $error("el_dfa_ctx_chk: request and need together in %m");

  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid |-> !ctx_req_valid && (ctx_need == EL_DFA_NEED_NONE))
  else $error("el_dfa_ctx_chk: response while another read waits in %m");

  assert property (@(posedge clk) disable iff (!rst_n) ctx_phase == EL_DFA_PHASE_FREE |-> !d_valid)
  else $error("el_dfa_ctx_chk: response to a free context in %m");

  // Payload buffer: a response fills a pending slot, and reserved room suffices
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_skip |-> slot_pending[rsp_slot] && !slot_valid[rsp_slot])
  else $error("el_dfa_ctx_chk: payload word without reserved slot in %m");

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> fetch_outstanding != 2'd0)
  else $error("el_dfa_ctx_chk: payload response without read in %m");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_outstanding <= 2'd2)
  else $error("el_dfa_ctx_chk: more than two payload reads open in %m");

endmodule

// ============================================================================
// Output queue
// ============================================================================
module el_dfa_outq_chk #(
    parameter int DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       match_push,
    input logic       rec_push,
    input logic       queue_in_ready,
    input logic [2:0] queue_reserved,
    input logic [2:0] queue_count
);

  assert property (@(posedge clk) disable iff (!rst_n) !(match_push && rec_push))
  else $error("el_dfa_outq_chk: two pushes in one cycle in %m");

  assert property (@(posedge clk) disable iff (!rst_n) (match_push || rec_push) |-> queue_in_ready)
  else $error("el_dfa_outq_chk: push into a full queue in %m");

  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) + int'(queue_reserved) <= DEPTH)
  else $error("el_dfa_outq_chk: credits exceed the queue in %m");

  assert property (@(posedge clk) disable iff (!rst_n) match_push |-> queue_reserved != '0)
  else $error("el_dfa_outq_chk: match word without credit in %m");

endmodule

// ============================================================================
// Scheduler progress
// ============================================================================
module el_dfa_sched_chk #(
    parameter int CONTEXTS = 4,
    parameter int WINDOW   = 4,
    parameter int TABLE    = 8,
    parameter int TABLE_W  = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               job_valid,
    input logic                               job_ready,
    input logic [CONTEXTS*EL_DFA_PHASE_W-1:0] ctx_phase,
    input logic [               CONTEXTS-1:0] start_valid,
    input logic                               rec_room,
    input logic                               rec_push,
    input logic [          EL_IMG_WORD_W-1:0] rec_data,
    input logic                               leave_done,
    input logic                               fin_go,
    input logic                               evict_go,
    input logic [                TABLE_W-1:0] fin_entry,
    input logic [                TABLE_W-1:0] evict_entry
);

  // The window and the port pin at most WINDOW + 1 entries once no context
  // scans, so one more entry is always unpinned and can be freed
  localparam int STALL_BOUND = 1;

  initial begin
    assert (TABLE >= WINDOW + 2)
    else $error("el_dfa_sched_chk: %0d table entries for a window of %0d in %m", TABLE, WINDOW);
  end

  // Settled: no context scans, the record queue has room and no LEAVE waits
  // for the end port
  logic [CONTEXTS-1:0] ctx_done;
  logic [CONTEXTS-1:0] ctx_running;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_phase
    assign ctx_done[index] = ctx_phase[index*EL_DFA_PHASE_W+:EL_DFA_PHASE_W] == EL_DFA_PHASE_DONE;
    assign ctx_running[index] =
        (ctx_phase[index*EL_DFA_PHASE_W+:EL_DFA_PHASE_W] == EL_DFA_PHASE_LOAD) ||
        (ctx_phase[index*EL_DFA_PHASE_W+:EL_DFA_PHASE_W] == EL_DFA_PHASE_SCAN);
  end

  int leaves_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaves_open <= 0;
    end else begin
      leaves_open <= leaves_open + int'(rec_push && rec_data[EL_DFA_REC_HAS_LEAVE]) -
          int'(leave_done);
    end
  end

  wire settled = (ctx_running == '0) && rec_room && (leaves_open == 0);
  wire waiting = (ctx_done != '0) || (job_valid && !job_ready);
  wire progress = rec_push || (start_valid != '0);

  // Settled cycles with work waiting and no record or start since the last one
  int  stall_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= 0;
    end else if (progress) begin
      stall_count <= 0;
    end else if (settled && waiting) begin
      stall_count <= stall_count + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) stall_count <= STALL_BOUND)
  else $error("el_dfa_sched_chk: done contexts and the job port stalled with the table full in %m");

  // A finish and a LEAVE in one record name two entries
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_go && evict_go |-> fin_entry != evict_entry)
  else $error("el_dfa_sched_chk: finish into the leaving entry in %m");

endmodule

// ============================================================================
// Binds
// ============================================================================
bind el_dfa el_dfa_chk #(
    .ENGINES(ENGINES)
) u_el_dfa_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job           (job),
    .end_valid     (end_valid),
    .end_ready     (end_ready),
    .end_rec       (end_rec),
    .match_valid   (match_valid),
    .match_ready   (match_ready),
    .match         (match),
    .pbuf_rd_valid (pbuf_rd_valid),
    .pbuf_rd_ready (pbuf_rd_ready),
    .pbuf_rd_cell  (pbuf_rd_cell),
    .pbuf_rd_word  (pbuf_rd_word),
    .pbuf_rd_tag   (pbuf_rd_tag),
    .pbuf_rsp_valid(pbuf_rsp_valid),
    .pbuf_rsp_tag  (pbuf_rsp_tag),
    .rld_valid     (rld_valid),
    .rld_ready     (rld_ready),
    .rld_target    (rld_target),
    .rld_addr      (rld_addr),
    .cnt_bytes     (cnt_bytes),
    .idle          (idle)
);

bind el_dfa_engine el_dfa_engine_chk #(
    .CONTEXTS(CONTEXTS)
) u_el_dfa_engine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job_slot        ({job[EL_JOB_GEN_LSB+:EL_GEN_W], job[EL_JOB_DFA_LSB+:EL_DFA_IDX_W]}),
    .root_any        (root_any),
    .root_rslot      (root_raddr[EL_DFA_ROOT_ADDR_W-1-:$clog2(EL_DFA_HDRS)]),
    .root_we         (root_we),
    .root_waddr      (root_waddr),
    .root_we_s1      (root_we_s1),
    .root_waddr_s1   (root_waddr_s1),
    .a_valid         (a_valid),
    .a_hit           (a_hit),
    .a_kind          (a_kind),
    .rm_valid        (rm_valid),
    .rm_grant        (rm_grant),
    .x_valid         (x_valid),
    .d_valid         (d_valid),
    .ctx_req_valid   (ctx_req_valid),
    .ctx_req_take    (ctx_req_take),
    .ctx_ret         (ctx_ret),
    .ctx_fresh_valid (ctx_fresh_valid),
    .ctx_credit_grant(ctx_credit_grant),
    .ctx_root_want   (ctx_root_want),
    .ctx_root_urgent (ctx_root_urgent),
    .ctx_root_grant  (ctx_root_grant),
    .idle            (idle)
);

bind el_dfa_ctx el_dfa_ctx_chk u_el_dfa_ctx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_phase        (ctx_phase),
    .ctx_need         (ctx_need),
    .ctx_req_valid    (ctx_req_valid),
    .d_valid          (d_valid),
    .start_valid      (start_valid),
    .finish           (finish),
    .fetch_outstanding(fetch_outstanding),
    .slot_valid       (slot_valid),
    .slot_pending     (slot_pending),
    .rsp_valid        (rsp_valid),
    .rsp_skip         (rsp_skip),
    .rsp_slot         (rsp_slot),
    .lookup_bypass    (lookup_bypass),
    .bypass_root      (bypass_root),
    .lookup_side      (lookup_side),
    .pf_flag          (pf_flag),
    .ctx_root_ok      (ctx_root_ok)
);

bind el_dfa_outq el_dfa_outq_chk #(
    .DEPTH(DEPTH)
) u_el_dfa_outq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .match_push    (match_push),
    .rec_push      (rec_push),
    .queue_in_ready(queue_in_ready),
    .queue_reserved(queue_reserved),
    .queue_count   (queue_count)
);

bind el_dfa_sched el_dfa_sched_chk #(
    .CONTEXTS(CONTEXTS),
    .WINDOW  (WINDOW),
    .TABLE   (TABLE),
    .TABLE_W (TABLE_W)
) u_el_dfa_sched_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_valid  (job_valid),
    .job_ready  (job_ready),
    .ctx_phase  (ctx_phase),
    .start_valid(start_valid),
    .rec_room   (rec_room),
    .rec_push   (rec_push),
    .rec_data   (rec_data),
    .leave_done (leave_done),
    .fin_go     (fin_go),
    .evict_go   (evict_go),
    .fin_entry  (fin_entry_sel),
    .evict_entry(evict_entry)
);
