// ============================================================================
// tb_el_pbuf.sv : packet buffer test with release-order reference
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

// Formal property checkers, included here as the unit build does not list them
`include "dv/checkers/el_pbuf_free_chk.sv"
`include "dv/checkers/el_pbuf_rel_chk.sv"
`include "dv/checkers/el_pbuf_bind.sv"

// Test processes update the reference in program order within a cycle and
// share its queues
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */

module tb_el_pbuf;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int FLOW_SLOTS = 8;
  localparam int READ_OUTSTANDING = 4;
  localparam int PROGRESS_LIMIT = 60000;
  localparam int CYCLE_LIMIT = 3000000;

  typedef enum int {
    FATE_PRS,
    FATE_HELD,
    FATE_TCP
  } fate_e;

  // Flow handles used by the test, spread over the table
  int flow_ids[FLOW_SLOTS] = '{0, 1, 2, 3, 777, 1024, 1500, 2047};

  int frames_total;
  int mode;
  int valid_percent;
  int ready_percent;
  int block_percent;
  int flows_used;
  int stall_from;
  int stall_to;
  int reset_at;

  // ==========================================================================
  // Frame record
  // ==========================================================================
  // The frame record is private to this test, and its members are used
  // through handles, which lint does not count
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class pb_frame;
    int serial;
    int len;
    int stored;
    int port;
    bit from_rsm;
    bit oversize;
    byte unsigned data[];
    int id;
    fate_e fate;
    bit tracked;
    int slot;
    bit vd_now;
    bit ends;
    bit late;
    bit coded_drop;
    logic [EL_RETX_W-1:0] drop_code;
    bit evasion;
    logic [1:0] verdict;
    bit read_first;
    bit vd_sent;
    bit left;
    bit resolved;
    // held frame: its place in the flow queue and the answer to its hold
    bit place;
    bit place_queued;
    bit answer_stage;
    bit refused;
    logic [EL_RETX_W-1:0] refuse_code;
    bit refuse_evasion;
    bit place_passed;
    bit place_behind;
    bit answer_sent;
    bit settled;
    bit place_sent;
    // the answer reached el_pbuf_dispatch before the place
    bit answered_first;
    // the directed rounds send the place only after the answer, or start the
    // copy that leads to the answer only after the place
    bit wait_answer;
    bit wait_place;
    // conflicting segment that el_rsm stored under EVASION_FWD, whose free
    // carries the kept mark, and the EVASION count seen at its settle
    bit kept;
    bit evasion_counted;
    int role;

    function new(int serial_number, bit rsm_side);
      int pick;
      serial   = serial_number;
      from_rsm = rsm_side;
      id       = -1;
      slot     = -1;
      pick     = $urandom_range(0, 99);
      if (mode == 1) len = $urandom_range(600, 2048);
      else if (pick < 5) len = $urandom_range(14, 59);
      else if (pick < 40) len = $urandom_range(60, 64);
      else if (pick < 70) len = $urandom_range(65, 600);
      else if (pick < 92) len = $urandom_range(601, 1518);
      else len = $urandom_range(1519, 2048);
      oversize = 1'b0;
      if (!rsm_side && mode != 1 && mode != 5 && $urandom_range(0, 99) < 3) begin
        len      = $urandom_range(2049, 2300);
        oversize = 1'b1;
      end
      stored = (len > 2048) ? 2048 : len;
      role   = -1;
      port   = $urandom_range(0, 15);
      data   = new[len];
      foreach (data[index]) data[index] = 8'($urandom);
      data[0] = 8'(serial);
      data[1] = 8'(serial >> 8);
      data[2] = 8'(serial >> 16);
      data[3] = 8'(serial >> 24);
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  always #1 clk = ~clk;

  logic                      prs_valid;
  logic                      prs_ready;
  logic [EL_AXIS_DATA_W-1:0] prs_data;
  logic [EL_AXIS_KEEP_W-1:0] prs_keep;
  logic                      prs_last;
  logic [     EL_PORT_W-1:0] prs_port;
  logic                      prs_id_valid;
  logic [   EL_PKT_ID_W-1:0] prs_id;
  logic                      prs_vd_valid;
  logic                      prs_vd_ready;
  logic [   EL_PKT_ID_W-1:0] prs_vd_pkt;
  logic [  EL_VERDICT_W-1:0] prs_vd_verdict;
  logic                      tcp_valid;
  logic                      tcp_ready;
  logic [   EL_PKT_ID_W-1:0] tcp_pkt;
  logic [     EL_FLOW_W-1:0] tcp_flow;
  logic                      tcp_tracked;
  logic                      tcp_vd_valid;
  logic [  EL_VERDICT_W-1:0] tcp_verdict;
  logic                      tcp_end;
  logic [     EL_RETX_W-1:0] tcp_retx;
  logic                      tcp_evasion;
  logic                      act_valid;
  logic                      act_ready;
  logic [   EL_PKT_ID_W-1:0] act_pkt;
  logic [  EL_VERDICT_W-1:0] act_verdict;
  logic                      rd_valid       [2];
  logic                      rd_ready       [2];
  logic [     EL_CELL_W-1:0] rd_cell        [2];
  logic                      rd_word        [2];
  logic [  EL_PRD_TAG_W-1:0] rd_tag         [2];
  logic                      rsp_valid      [2];
  logic [     EL_WORD_W-1:0] rsp_data       [2];
  logic [     EL_CELL_W-1:0] rsp_next       [2];
  logic [  EL_PRD_TAG_W-1:0] rsp_tag        [2];
  logic                      rsm_wr_valid;
  logic                      rsm_wr_ready;
  logic [     EL_WORD_W-1:0] rsm_wr_data;
  logic [    EL_BYTES_W-1:0] rsm_wr_bytes;
  logic                      rsm_wr_last;
  logic [     EL_PORT_W-1:0] rsm_wr_port;
  logic                      rsm_id_valid;
  logic [   EL_PKT_ID_W-1:0] rsm_id;
  logic                      rsm_vd_valid;
  logic                      rsm_vd_ready;
  logic [   EL_PKT_ID_W-1:0] rsm_vd_pkt;
  logic                      rsm_vd_kept;
  logic                      fc_unpin_valid;
  logic                      fc_unpin_ready;
  logic [     EL_FLOW_W-1:0] fc_unpin_flow;
  logic                      install_valid;
  logic [     EL_FLOW_W-1:0] install_flow;
  logic                      m_axis_tvalid;
  logic                      m_axis_tready;
  logic [EL_AXIS_DATA_W-1:0] m_axis_tdata;
  logic [EL_AXIS_KEEP_W-1:0] m_axis_tkeep;
  logic                      m_axis_tlast;
  logic [    EL_TUSER_W-1:0] m_axis_tuser;
  logic [               5:0] cnt_inc;
  logic [      EL_LEN_W-1:0] cnt_bytes;
  logic                      idle;

  el_pbuf u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .prs_valid     (prs_valid),
      .prs_ready     (prs_ready),
      .prs_data      (prs_data),
      .prs_keep      (prs_keep),
      .prs_last      (prs_last),
      .prs_port      (prs_port),
      .prs_id_valid  (prs_id_valid),
      .prs_id        (prs_id),
      .prs_vd_valid  (prs_vd_valid),
      .prs_vd_ready  (prs_vd_ready),
      .prs_vd_pkt    (prs_vd_pkt),
      .prs_vd_verdict(prs_vd_verdict),
      .tcp_valid     (tcp_valid),
      .tcp_ready     (tcp_ready),
      .tcp_pkt       (tcp_pkt),
      .tcp_flow      (tcp_flow),
      .tcp_tracked   (tcp_tracked),
      .tcp_vd_valid  (tcp_vd_valid),
      .tcp_verdict   (tcp_verdict),
      .tcp_end       (tcp_end),
      .tcp_dir       (1'b0),
      .tcp_retx      (tcp_retx),
      .tcp_evasion   (tcp_evasion),
      .act_valid     (act_valid),
      .act_ready     (act_ready),
      .act_pkt       (act_pkt),
      .act_verdict   (act_verdict),
      .rsm_rd_valid  (rd_valid[1]),
      .rsm_rd_ready  (rd_ready[1]),
      .rsm_rd_cell   (rd_cell[1]),
      .rsm_rd_word   (rd_word[1]),
      .rsm_rd_tag    (rd_tag[1]),
      .rsm_rsp_valid (rsp_valid[1]),
      .rsm_rsp_data  (rsp_data[1]),
      .rsm_rsp_next  (rsp_next[1]),
      .rsm_rsp_tag   (rsp_tag[1]),
      .rsm_wr_valid  (rsm_wr_valid),
      .rsm_wr_ready  (rsm_wr_ready),
      .rsm_wr_data   (rsm_wr_data),
      .rsm_wr_bytes  (rsm_wr_bytes),
      .rsm_wr_last   (rsm_wr_last),
      .rsm_wr_port   (rsm_wr_port),
      .rsm_id_valid  (rsm_id_valid),
      .rsm_id        (rsm_id),
      .rsm_vd_valid  (rsm_vd_valid),
      .rsm_vd_ready  (rsm_vd_ready),
      .rsm_vd_pkt    (rsm_vd_pkt),
      .rsm_vd_kept   (rsm_vd_kept),
      .dfa_rd_valid  (rd_valid[0]),
      .dfa_rd_ready  (rd_ready[0]),
      .dfa_rd_cell   (rd_cell[0]),
      .dfa_rd_word   (rd_word[0]),
      .dfa_rd_tag    (rd_tag[0]),
      .dfa_rsp_valid (rsp_valid[0]),
      .dfa_rsp_data  (rsp_data[0]),
      .dfa_rsp_next  (rsp_next[0]),
      .dfa_rsp_tag   (rsp_tag[0]),
      .fill_valid    (install_valid),
      .fill_flow     (install_flow),
      .fc_unpin_valid(fc_unpin_valid),
      .fc_unpin_ready(fc_unpin_ready),
      .fc_unpin_flow (fc_unpin_flow),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .cnt_inc       (cnt_inc),
      .cnt_bytes     (cnt_bytes),
      .idle          (idle)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  pb_frame by_serial[int];
  pb_frame prs_todo[$];
  pb_frame rsm_todo[$];
  pb_frame prs_wait_id[$];
  pb_frame rsm_wait_id[$];
  pb_frame tcp_queue[$];
  pb_frame act_pool[$];
  pb_frame prs_vd_pool[$];
  pb_frame rsm_vd_pool[$];
  pb_frame read_jobs[2][$];
  pb_frame model_queue[FLOW_SLOTS][$];
  pb_frame fwd_order[FLOW_SLOTS][$];
  pb_frame egress_order[FLOW_SLOTS][$];
  bit blocked[FLOW_SLOTS];
  bit paused[FLOW_SLOTS];
  bit [$clog2(FLOW_SLOTS)-1:0] install_slot;
  int live_id[int];
  // held frames by packet id, the latest to use each id
  pb_frame held_by_id[int];
  // refused held frames by packet id, waiting for their unpin
  pb_frame refused_by_id[int][$];
  // kinds of the unpins queued in el_pbuf_dispatch, and their packet ids
  bit unpin_refusal[$];
  int unpin_pkt[$];
  pb_frame round_frames[int];
  int round_next;

  int cycle;
  int last_progress;
  int generated;
  int stored_count;
  int resolved_count;
  int expected_tx;
  int seen_tx;
  int expected_drop_blocked;
  int expected_window;
  int counted_window;
  int expected_refused;
  int counted_refused;
  int expected_evasion;
  int counted_evasion;
  int coded_blocked[2**EL_RETX_W];
  int evasion_blocked;
  int counted_tx;
  int counted_drop_blocked;
  longint counted_tx_bytes;
  longint seen_tx_bytes;
  int unpins;
  int tracked_count;
  int block_verdicts;
  int blocked_with_fwd;
  int end_lifts;
  int late_drops;
  int install_clears;
  int places_passed;
  int places_behind;
  int refusals;
  int refusals_early;
  int refusals_late_block;
  int answers_first;
  int kept_counted;
  int kept_blocked;
  // kept conflicts by order (answer first) and place (behind a block)
  int kept_cases[2][2];
  int late_round;
  int forgets;
  int ingress_waits;
  int stall_cycles;
  int min_avail;
  int max_read_latency;
  int reads_done;
  bit in_test;

  function automatic void fail(input string message);
    $display("FAIL tb_el_pbuf: cycle %0d: %s", cycle, message);
    $fatal(1, "FAIL tb_el_pbuf");
  endfunction

  function automatic int slot_of(int flow);
    foreach (flow_ids[index]) if (flow_ids[index] == flow) return index;
    return -1;
  endfunction

  // Resolved frames: verdict sent for untracked ones, unpin seen for tracked
  function automatic void resolve(pb_frame frame);
    if (!frame.resolved) begin
      frame.resolved = 1'b1;
      resolved_count++;
    end
  endfunction

  // ==========================================================================
  // Frame generation and fate
  // ==========================================================================
  function automatic void generate_frames();
    for (int index = 0; index < frames_total; index++) begin
      pb_frame frame = new(generated, (mode != 1) && (mode != 5) && ($urandom_range(0, 99) < 15));
      if (mode == 5) frame.role = generated % 8;
      by_serial[generated] = frame;
      generated++;
      if (frame.from_rsm) rsm_todo.push_back(frame);
      else prs_todo.push_back(frame);
    end
  endfunction

  function automatic logic [1:0] draw_verdict(bit allow_block);
    int pick = $urandom_range(0, 99);
    if (mode == 1) return EL_VERDICT_FWD;
    if (allow_block && pick < block_percent) return EL_VERDICT_BLOCK;
    if (pick < block_percent + 18) return EL_VERDICT_DROP;
    return EL_VERDICT_FWD;
  endfunction

  function automatic void assign_fate(pb_frame frame);
    int pick = $urandom_range(0, 99);
    if (mode == 5) begin
      assign_round(frame);
    end else if (frame.oversize) begin
      frame.fate    = FATE_PRS;
      frame.verdict = EL_VERDICT_DROP;
      prs_vd_pool.push_back(frame);
    end else if (mode == 4) begin
      // Rounds of five frames of one flow: a block, then frames with and
      // without verdicts at the enqueue that el_tcp offers only after the
      // block frame has left, a frame that ends the flow in every other
      // round, and a frame after it.
      frame.fate    = FATE_TCP;
      frame.tracked = 1'b1;
      frame.vd_now  = (late_round % 5 != 0) && (late_round % 5 != 2);
      frame.verdict = (late_round % 5 == 0) ? EL_VERDICT_BLOCK : EL_VERDICT_FWD;
      frame.read_first = 1'b0;
      frame.ends    = (late_round % 5 == 3) && ((late_round / 5) % 2 == 0);
      frame.coded_drop = (late_round % 5 == 3) && ((late_round / 5) % 2 == 1);
      if (frame.coded_drop) begin
        frame.verdict = EL_VERDICT_DROP;
        draw_code(frame, (late_round / 10) % 3);
      end
      // the frame that waits for el_act is a conflict in every third round
      frame.evasion = frame.evasion || ((late_round % 5 == 2) && ((late_round / 5) % 3 == 0));
      late_round++;
      tcp_queue.push_back(frame);
    end else if (mode != 1 && !frame.from_rsm && pick < 12) begin
      frame.fate    = FATE_PRS;
      frame.verdict = ($urandom_range(0, 99) < 70) ? EL_VERDICT_FWD : EL_VERDICT_DROP;
      prs_vd_pool.push_back(frame);
    end else if (mode != 1 && pick < ((mode == 3) ? 13 : 22)) begin
      frame.fate = FATE_HELD;
      frame.verdict = EL_VERDICT_FREE;
      if (frame.from_rsm) begin
        // a re-injected frame that el_rsm could not release: freed, no place
        read_jobs[1].push_back(frame);
      end else begin
        // a held frame takes its place, and el_rsm stores it or el_tcp
        // refuses it, in either order with the place for a stored one
        frame.place   = 1'b1;
        frame.tracked = 1'b1;
        frame.vd_now  = 1'b1;
        frame.refused = ($urandom_range(0, 99) < 40);
        if (frame.refused) draw_refusal(frame, $urandom_range(0, 99));
        else read_jobs[1].push_back(frame);
        frame.kept = !frame.refused && ($urandom_range(0, 99) < 30);
        held_by_id[frame.id] = frame;
        // el_tcp's queue toward el_pbuf can hold a place until after the free
        frame.place_queued = frame.refused || ($urandom_range(0, 99) < 80);
        if (frame.place_queued) tcp_queue.push_back(frame);
      end
    end else begin
      frame.fate = FATE_TCP;
      frame.tracked = ($urandom_range(0, 99) < 85);
      frame.vd_now = ($urandom_range(0, 99) < 30);
      frame.verdict = frame.vd_now ?
          (($urandom_range(0, 99) < 80) ? EL_VERDICT_FWD : EL_VERDICT_DROP) : draw_verdict(1'b1);
      frame.read_first = !frame.vd_now && ($urandom_range(0, 99) < 40);
      frame.ends = ($urandom_range(0, 99) < ((mode == 2) ? 10 : 5));
      // half the drops of el_tcp carry a code and are settled here
      frame.coded_drop = frame.tracked && frame.vd_now && (frame.verdict == EL_VERDICT_DROP) &&
          !frame.ends && ($urandom_range(0, 1) == 0);
      if (frame.coded_drop) draw_code(frame, $urandom_range(0, 2));
      // some frames that wait for el_act carry a conflict
      frame.evasion = frame.evasion || (frame.tracked && !frame.vd_now &&
          ($urandom_range(0, 99) < 15));
      tcp_queue.push_back(frame);
    end
  endfunction

  // Drop code of el_tcp: out of window or a dropped conflict
  function automatic void draw_code(pb_frame frame, int kind);
    if (kind % 2 == 0) begin
      frame.drop_code = EL_RETX_OOW;
    end else begin
      frame.drop_code = EL_RETX_CONFLICT;
      frame.evasion   = 1'b1;
    end
  endfunction

  // Refusal of a hold: counted HOLD_REFUSED and a conflict half the time, a
  // conflict that is dropped, or a DRAM error that counts nothing
  function automatic void draw_refusal(pb_frame frame, int pick);
    if (pick < 45) begin
      frame.refuse_code    = EL_RETX_REFUSED;
      frame.refuse_evasion = (pick % 2 == 0);
    end else if (pick < 90) begin
      frame.refuse_code    = EL_RETX_CONFLICT;
      frame.refuse_evasion = 1'b1;
    end else begin
      frame.refuse_code    = EL_RETX_NONE;
      frame.refuse_evasion = 1'b0;
    end
  endfunction

  // Rounds of eight frames of one flow, offered to el_tcp in this order: a
  // frame that waits for el_act, a held frame refused only after the next
  // frame, a block frame, a held frame after it that is refused, a kept
  // conflict after it, a frame that ends the flow, a kept conflict after the
  // end and a held frame that el_rsm stores. Every kept conflict is freed
  // without a release. The first of them is answered before its place is
  // sent in even rounds and after it in odd rounds, and the second the other
  // way round.
  function automatic void assign_round(pb_frame frame);
    int round = frame.serial / 8;
    frame.fate    = FATE_TCP;
    frame.tracked = 1'b1;
    frame.vd_now  = 1'b0;
    frame.verdict = EL_VERDICT_FWD;
    case (frame.role)
      1, 3, 4, 6, 7: begin
        frame.fate    = FATE_HELD;
        frame.place   = 1'b1;
        frame.vd_now  = 1'b1;
        frame.verdict = EL_VERDICT_FREE;
        frame.refused = (frame.role == 1) || (frame.role == 3);
        held_by_id[frame.id] = frame;
        if (frame.role == 1) begin
          frame.refuse_code    = (round % 3 == 1) ? EL_RETX_CONFLICT : EL_RETX_REFUSED;
          frame.refuse_evasion = (round % 3 != 0);
        end else if (frame.role == 3) begin
          frame.refuse_code    = EL_RETX_REFUSED;
          frame.refuse_evasion = 1'b1;
        end else if (frame.role == 7) begin
          read_jobs[1].push_back(frame);
        end else begin
          frame.kept        = 1'b1;
          frame.wait_answer = ((round % 2 == 0) == (frame.role == 4));
          frame.wait_place  = !frame.wait_answer;
          if (frame.wait_answer) read_jobs[1].push_back(frame);
        end
      end
      2: frame.verdict = EL_VERDICT_BLOCK;
      5: begin
        frame.vd_now = 1'b1;
        frame.ends   = 1'b1;
      end
      default: begin
      end
    endcase
    frame.place_queued = frame.place;
    round_frames[frame.serial] = frame;
    while (round_frames.exists(round_next)) begin
      tcp_queue.push_back(round_frames[round_next]);
      round_frames.delete(round_next);
      round_next++;
    end
  endfunction

  // Places that reach the head of their flow queue leave it at once, with the
  // queue's blocked bit
  function automatic int pass_places(logic [2:0] slot);
    int passed = 0;
    while (model_queue[slot].size() != 0 && model_queue[slot][0].place) begin
      pb_frame frame = model_queue[slot].pop_front();
      frame.place_passed = 1'b1;
      frame.place_behind = blocked[slot];
      places_passed++;
      if (blocked[slot]) places_behind++;
      passed++;
      settle(frame);
    end
    return passed;
  endfunction

  // A held frame is settled once its place has left and its hold is
  // answered. A stored frame is freed, and a refused one is dropped and
  // counted by the blocked bit of its place, and unpins its flow.
  function automatic void settle(pb_frame frame);
    if (!frame.place_passed || !frame.answer_sent || frame.settled) return;
    frame.settled = 1'b1;
    live_id.delete(frame.id);
    if (!frame.refused) begin
      // a kept conflict counts here, whatever later happens to the segment
      if (frame.kept) begin
        if (frame.place_behind) begin
          kept_blocked++;
        end else begin
          kept_counted++;
          expected_evasion++;
        end
      end
      resolve(frame);
      return;
    end
    refusals++;
    tracked_count++;
    refused_by_id[frame.id].push_back(frame);
    if (frame.refuse_code != EL_RETX_NONE) begin
      if (frame.place_behind) begin
        expected_drop_blocked++;
        coded_blocked[frame.refuse_code]++;
      end else if (frame.refuse_code == EL_RETX_REFUSED) begin
        expected_refused++;
      end
    end
    if (frame.refuse_evasion && frame.place_behind) evasion_blocked++;
    else if (frame.refuse_evasion) expected_evasion++;
  endfunction

  // An EVASION count at the settle of a held frame: both its place and its
  // answer have been sent, the frame owes the count as a kept conflict or a
  // counted refusal, and it is counted once. Whether its place was behind a
  // block is known to the reference only when the place leaves, so that is
  // checked at the end.
  function automatic void count_held_evasion();
    int pkt = int'(u_dut.u_dispatch.disp_pkt_s1);
    pb_frame frame;
    if (!held_by_id.exists(pkt)) fail($sformatf("EVASION at the settle of packet %0d, not held", pkt));
    frame = held_by_id[pkt];
    if (!frame.place_sent || !frame.answer_sent)
      fail($sformatf("EVASION for held frame %0d before its place and answer were sent",
                     frame.serial));
    if (frame.refused ? !frame.refuse_evasion : !frame.kept)
      fail($sformatf("EVASION at the settle of held frame %0d, which owes none", frame.serial));
    if (frame.evasion_counted)
      fail($sformatf("EVASION counted twice for held frame %0d", frame.serial));
    frame.evasion_counted = 1'b1;
  endfunction

  function automatic void frame_stored(pb_frame frame, int id);
    if (live_id.exists(id))
      fail($sformatf("packet id %0d reused while frame %0d is stored", id, live_id[id]));
    live_id[id] = frame.serial;
    frame.id = id;
    stored_count++;
    assign_fate(frame);
  endfunction

  function automatic void verdict_given(pb_frame frame);
    frame.vd_sent = 1'b1;
    live_id.delete(frame.id);
    if (!frame.tracked) begin
      if (frame.verdict == EL_VERDICT_FWD) expected_tx++;
      resolve(frame);
    end
  endfunction

  // ==========================================================================
  // Ingress drivers
  // ==========================================================================
  pb_frame prs_frame;
  int      prs_beat_index;
  pb_frame rsm_frame;
  int      rsm_word_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_valid <= 1'b0;
      prs_frame = null;
      prs_beat_index = 0;
    end else begin
      if (prs_valid && prs_ready) begin
        last_progress = cycle;
        if (prs_last) begin
          prs_wait_id.push_back(prs_frame);
          prs_frame = null;
        end else begin
          prs_beat_index++;
        end
      end
      if (!prs_valid || prs_ready) begin
        // the directed rounds store each round's frames together
        if (prs_frame == null && prs_todo.size() != 0 &&
            (mode != 5 || prs_todo[0].serial < round_next + 16)) begin
          prs_frame = prs_todo.pop_front();
          prs_beat_index = 0;
        end
        if (prs_frame != null && ($urandom_range(0, 99) < valid_percent)) begin
          int first;
          int count;
          logic [EL_AXIS_DATA_W-1:0] beat;
          first = prs_beat_index * 16;
          count = (prs_frame.len - first > 16) ? 16 : prs_frame.len - first;
          beat  = {$urandom, $urandom, $urandom, $urandom};
          for (int byte_index = 0; byte_index < count; byte_index++)
          beat[byte_index*8+:8] = prs_frame.data[first+byte_index];
          prs_valid <= 1'b1;
          prs_data  <= beat;
          prs_keep  <= 16'(~(17'h1ffff << count));
          prs_last  <= (first + count == prs_frame.len);
          prs_port  <= 4'(prs_frame.port);
        end else begin
          prs_valid <= 1'b0;
          prs_data  <= {$urandom, $urandom, $urandom, $urandom};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsm_wr_valid <= 1'b0;
      rsm_frame = null;
      rsm_word_index = 0;
    end else begin
      if (rsm_wr_valid && rsm_wr_ready) begin
        last_progress = cycle;
        if (rsm_wr_last) begin
          rsm_wait_id.push_back(rsm_frame);
          rsm_frame = null;
        end else begin
          rsm_word_index++;
        end
      end
      if (!rsm_wr_valid || rsm_wr_ready) begin
        if (rsm_frame == null && rsm_todo.size() != 0 &&
            (mode != 5 || rsm_todo[0].serial < round_next + 16)) begin
          rsm_frame = rsm_todo.pop_front();
          rsm_word_index = 0;
        end
        if (rsm_frame != null && ($urandom_range(0, 99) < valid_percent)) begin
          int first;
          int count;
          logic [EL_WORD_W-1:0] word;
          first = rsm_word_index * 32;
          count = (rsm_frame.len - first > 32) ? 32 : rsm_frame.len - first;
          for (int part = 0; part < 8; part++) word[part*32+:32] = $urandom;
          for (int byte_index = 0; byte_index < count; byte_index++)
          word[byte_index*8+:8] = rsm_frame.data[first+byte_index];
          rsm_wr_valid <= 1'b1;
          rsm_wr_data  <= word;
          rsm_wr_bytes <= 6'(count);
          rsm_wr_last  <= (first + count == rsm_frame.len);
          rsm_wr_port  <= 4'(rsm_frame.port);
        end else begin
          rsm_wr_valid <= 1'b0;
        end
      end
    end
  end

  // Packet ids, in frame order per writer
  always @(posedge clk) begin
    if (rst_n && in_test) begin
      if (prs_id_valid) begin
        if (prs_wait_id.size() == 0) fail("ingress packet id without a frame");
        frame_stored(prs_wait_id.pop_front(), int'(prs_id));
      end
      if (rsm_id_valid) begin
        if (rsm_wait_id.size() == 0) fail("re-injection packet id without a frame");
        frame_stored(rsm_wait_id.pop_front(), int'(rsm_id));
      end
    end
  end

  // ==========================================================================
  // Enqueue and verdict drivers
  // ==========================================================================
  // One process drives el_tcp and el_act so that a block verdict is never
  // presented while an enqueue of the same flow is pending. Later enqueues
  // of a flow with a block verdict wait until its queue has drained.
  pb_frame tcp_frame;
  pb_frame act_frame;
  pb_frame prs_vd_frame;
  pb_frame rsm_vd_frame;

  function automatic bit tcp_presents(int slot);
    return (tcp_frame != null) && tcp_frame.tracked && (tcp_frame.slot == slot);
  endfunction

  function automatic int pick_slot();
    int free_slots[$];
    for (int slot = 0; slot < flows_used; slot++) if (!paused[slot]) free_slots.push_back(slot);
    if (free_slots.size() == 0) return -1;
    return free_slots[$urandom_range(0, free_slots.size()-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tcp_valid    <= 1'b0;
      tcp_retx     <= EL_RETX_NONE;
      tcp_evasion  <= 1'b0;
      act_valid    <= 1'b0;
      prs_vd_valid <= 1'b0;
      rsm_vd_valid <= 1'b0;
      tcp_frame = null;
      act_frame = null;
      prs_vd_frame = null;
      rsm_vd_frame = null;
    end else begin
      // Transfers
      if (tcp_valid && tcp_ready) begin
        last_progress = cycle;
        if (tcp_frame.answer_stage) begin
          // refusal of a held frame
          tcp_frame.answer_sent = 1'b1;
          if (!tcp_frame.place_passed) refusals_early++;
          if (tcp_frame.role == 1 && !by_serial[tcp_frame.serial+1].vd_sent)
            refusals_late_block++;
          settle(tcp_frame);
        end else if (tcp_frame.place) begin
          model_queue[tcp_frame.slot].push_back(tcp_frame);
          tcp_frame.place_sent = 1'b1;
          if (tcp_frame.answer_sent) answers_first++;
          if (tcp_frame.wait_place) read_jobs[1].push_back(tcp_frame);
          void'(pass_places(3'(tcp_frame.slot)));
          if (tcp_frame.refused) begin
            tcp_frame.answer_stage = 1'b1;
            tcp_queue.push_back(tcp_frame);
          end
        end else begin
          if (tcp_frame.tracked) begin
            tcp_frame.late = blocked[tcp_frame.slot] && (model_queue[tcp_frame.slot].size() == 0);
            model_queue[tcp_frame.slot].push_back(tcp_frame);
            tracked_count++;
          end
          if (tcp_frame.vd_now) verdict_given(tcp_frame);
          else if (tcp_frame.read_first) read_jobs[0].push_back(tcp_frame);
          else act_pool.push_back(tcp_frame);
        end
        tcp_frame = null;
      end
      if (act_valid && act_ready) begin
        last_progress = cycle;
        verdict_given(act_frame);
        act_frame = null;
      end
      if (prs_vd_valid && prs_vd_ready) begin
        last_progress = cycle;
        verdict_given(prs_vd_frame);
        prs_vd_frame = null;
      end
      if (rsm_vd_valid && rsm_vd_ready) begin
        last_progress = cycle;
        if (rsm_vd_frame.place) begin
          rsm_vd_frame.answer_sent = 1'b1;
          if (!rsm_vd_frame.place_queued) begin
            rsm_vd_frame.place_queued = 1'b1;
            tcp_queue.push_back(rsm_vd_frame);
          end
          settle(rsm_vd_frame);
        end else begin
          verdict_given(rsm_vd_frame);
        end
        rsm_vd_frame = null;
      end

      // el_tcp: flow chosen when presented
      if (!tcp_valid || tcp_ready) begin
        tcp_valid <= 1'b0;
        if (tcp_queue.size() != 0 && ($urandom_range(0, 99) < valid_percent)) begin
          tcp_frame = tcp_queue.pop_front();
          if (tcp_frame.place && !tcp_frame.answer_stage && tcp_frame.wait_answer &&
              !tcp_frame.answer_sent) begin
            tcp_queue.push_front(tcp_frame);
            tcp_frame = null;
          end else if (tcp_frame.tracked && !tcp_frame.answer_stage) begin
            tcp_frame.slot = pick_slot();
            // the directed rounds and held frames wait for their paused flow
            if (tcp_frame.slot < 0 && (mode == 4 || mode == 5 || tcp_frame.place)) begin
              tcp_queue.push_front(tcp_frame);
              tcp_frame = null;
            end else if (tcp_frame.slot < 0) begin
              tcp_frame.tracked = 1'b0;
              tcp_frame.coded_drop = 1'b0;
              tcp_frame.evasion = 1'b0;
            end
          end
        end
        if (tcp_frame != null && tcp_frame.answer_stage) begin
          tcp_valid    <= 1'b1;
          tcp_pkt      <= 11'(tcp_frame.id);
          tcp_flow     <= 11'(flow_ids[tcp_frame.slot]);
          tcp_tracked  <= 1'b0;
          tcp_vd_valid <= 1'b1;
          tcp_verdict  <= EL_VERDICT_FREE;
          tcp_retx     <= tcp_frame.refuse_code;
          tcp_evasion  <= tcp_frame.refuse_evasion;
          tcp_end      <= 1'b0;
        end else if (tcp_frame != null && tcp_frame.place) begin
          tcp_valid    <= 1'b1;
          tcp_pkt      <= 11'(tcp_frame.id);
          tcp_flow     <= 11'(flow_ids[tcp_frame.slot]);
          tcp_tracked  <= 1'b1;
          tcp_vd_valid <= 1'b1;
          tcp_verdict  <= EL_VERDICT_FREE;
          tcp_retx     <= EL_RETX_NONE;
          tcp_evasion  <= 1'b0;
          tcp_end      <= 1'b0;
        end else if (tcp_frame != null) begin
          if (!tcp_frame.tracked && tcp_frame.verdict == EL_VERDICT_BLOCK)
            tcp_frame.verdict = EL_VERDICT_DROP;
          tcp_valid    <= 1'b1;
          tcp_pkt      <= 11'(tcp_frame.id);
          tcp_flow     <= tcp_frame.tracked ? 11'(flow_ids[tcp_frame.slot]) : 11'($urandom);
          tcp_tracked  <= tcp_frame.tracked;
          tcp_vd_valid <= tcp_frame.vd_now;
          tcp_verdict  <= tcp_frame.coded_drop ? EL_VERDICT_FWD :
              tcp_frame.vd_now ? tcp_frame.verdict : 2'($urandom);
          tcp_retx     <= tcp_frame.coded_drop ? tcp_frame.drop_code : EL_RETX_NONE;
          // an untracked frame's flag is never read
          tcp_evasion  <= tcp_frame.tracked ? tcp_frame.evasion : 1'($urandom);
          tcp_end      <= tcp_frame.tracked && tcp_frame.ends;
        end
      end

      // el_act: any order across and within flows
      if (!act_valid || act_ready) begin
        act_valid <= 1'b0;
        if (act_pool.size() != 0 && ($urandom_range(0, 99) < valid_percent)) begin
          int index;
          pb_frame frame;
          bit hold;
          index = $urandom_range(0, act_pool.size() - 1);
          frame = act_pool[index];
          hold = frame.tracked && (frame.verdict == EL_VERDICT_BLOCK) &&
              (tcp_frame != null) && tcp_frame.tracked && (tcp_frame.slot == frame.slot);
          if (!hold) begin
            act_pool.delete(index);
            act_frame = frame;
            if (frame.tracked && frame.verdict == EL_VERDICT_BLOCK) begin
              paused[frame.slot] = 1'b1;
              block_verdicts++;
            end
            act_valid   <= 1'b1;
            act_pkt     <= 11'(frame.id);
            act_verdict <= frame.verdict;
          end
        end
      end

      // el_prs verdicts
      if (!prs_vd_valid || prs_vd_ready) begin
        prs_vd_valid <= 1'b0;
        if (prs_vd_pool.size() != 0 && ($urandom_range(0, 99) < valid_percent)) begin
          int index;
          index = $urandom_range(0, prs_vd_pool.size() - 1);
          prs_vd_frame = prs_vd_pool[index];
          prs_vd_pool.delete(index);
          prs_vd_valid   <= 1'b1;
          prs_vd_pkt     <= 11'(prs_vd_frame.id);
          prs_vd_verdict <= prs_vd_frame.verdict;
        end
      end

      // el_rsm frees
      if (!rsm_vd_valid || rsm_vd_ready) begin
        rsm_vd_valid <= 1'b0;
        if (rsm_vd_pool.size() != 0 && ($urandom_range(0, 99) < valid_percent)) begin
          rsm_vd_frame = rsm_vd_pool.pop_front();
          rsm_vd_valid <= 1'b1;
          rsm_vd_pkt   <= 11'(rsm_vd_frame.id);
          rsm_vd_kept  <= rsm_vd_frame.kept;
        end
      end
    end
  end

  // ==========================================================================
  // Read ports: payload reads (0) and block-copy reads (1)
  // ==========================================================================
  pb_frame read_frame    [2];
  int      read_next_word[2];
  int      read_cells    [2] [$];
  pb_frame expect_frame  [2] [$];
  int      expect_word   [2] [$];
  int      expect_tag    [2] [$];
  int      expect_time   [2] [$];
  int      read_tag      [2];
  int      read_answered [2];

  for (genvar port = 0; port < 2; port++) begin : g_reader
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid[port] <= 1'b0;
        read_frame[port] = null;
        expect_frame[port].delete();
        expect_word[port].delete();
        expect_tag[port].delete();
        expect_time[port].delete();
      end else begin
        // Responses in request order
        if (rsp_valid[port]) begin
          pb_frame frame;
          int word;
          if (expect_frame[port].size() == 0)
            fail($sformatf("read port %0d: unrequested response", port));
          frame = expect_frame[port].pop_front();
          word  = expect_word[port].pop_front();
          if (int'(rsp_tag[port]) != expect_tag[port].pop_front())
            fail($sformatf("read port %0d: tag %0d out of order", port, rsp_tag[port]));
          if (cycle - expect_time[port][0] > max_read_latency)
            max_read_latency = cycle - expect_time[port][0];
          void'(expect_time[port].pop_front());
          for (int byte_index = 0; byte_index < 32; byte_index++) begin
            int offset;
            offset = word * 32 + byte_index;
            if (offset < frame.stored && rsp_data[port][byte_index*8+:8] != frame.data[offset])
              fail($sformatf(
                   "read port %0d: frame %0d byte %0d is %02h, expected %02h",
                   port,
                   frame.serial,
                   offset,
                   rsp_data[port][byte_index*8+:8],
                   frame.data[offset]
                   ));
          end
          if ((word % 2) == 0 && (word / 2 + 1) * 64 < frame.stored) begin
            if (read_cells[port].size() == word / 2 + 1)
              read_cells[port].push_back(int'(rsp_next[port]));
          end else if ((word % 2) == 1 && (word / 2 + 1) * 64 < frame.stored) begin
            if (read_cells[port][word/2+1] != int'(rsp_next[port]))
              fail($sformatf("read port %0d: next cell differs between words of a cell", port));
          end
          read_answered[port]++;
          if (read_answered[port] == (frame.stored + 31) / 32) begin
            reads_done++;
            if (port == 0) act_pool.push_back(frame);
            else rsm_vd_pool.push_back(frame);
            read_frame[port] = null;
          end
        end

        // Requests
        if (rd_valid[port] && rd_ready[port]) begin
          expect_frame[port].push_back(read_frame[port]);
          expect_word[port].push_back(read_next_word[port]);
          expect_tag[port].push_back(int'(rd_tag[port]));
          expect_time[port].push_back(cycle);
          read_next_word[port]++;
          read_tag[port] = (read_tag[port] + 1) % 256;
        end
        if (read_frame[port] == null && expect_frame[port].size() == 0 &&
            read_jobs[port].size() != 0) begin
          read_frame[port] = read_jobs[port].pop_front();
          read_next_word[port] = 0;
          read_answered[port] = 0;
          read_cells[port].delete();
          read_cells[port].push_back(read_frame[port].id);
        end
        if (!rd_valid[port] || rd_ready[port]) begin
          rd_valid[port] <= 1'b0;
          if (read_frame[port] != null && read_next_word[port] * 32 < read_frame[port].stored &&
              read_next_word[port] / 2 < read_cells[port].size() &&
              expect_frame[port].size() < READ_OUTSTANDING &&
              ($urandom_range(
                  0, 99
              ) < valid_percent)) begin
            rd_valid[port] <= 1'b1;
            rd_cell[port]  <= 11'(read_cells[port][read_next_word[port]/2]);
            rd_word[port]  <= read_next_word[port][0];
            rd_tag[port]   <= 8'(read_tag[port]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pin releases and the release-order reference
  // ==========================================================================
  function automatic void match_order(logic [2:0] slot);
    while (fwd_order[slot].size() != 0 && egress_order[slot].size() != 0) begin
      pb_frame expected = fwd_order[slot].pop_front();
      pb_frame seen = egress_order[slot].pop_front();
      if (expected != seen)
        fail($sformatf(
             "flow %0d: frame %0d left, expected frame %0d",
             flow_ids[slot],
             seen.serial,
             expected.serial
             ));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_unpin_ready <= 1'b0;
      install_valid  <= 1'b0;
    end else begin
      install_valid <= 1'b0;
      if (install_valid) paused[install_slot] = 1'b0;
      if (fc_unpin_valid && fc_unpin_ready) begin
        int slot;
        int pkt;
        bit refusal;
        bit conflict;
        int passed;
        pb_frame frame;
        slot = slot_of(int'(fc_unpin_flow));
        last_progress = cycle;
        unpins++;
        if (unpin_pkt.size() == 0) fail("unpin that el_pbuf_dispatch did not queue");
        pkt = unpin_pkt.pop_front();
        refusal = unpin_refusal.pop_front();
        if (slot < 0) fail($sformatf("unpin of unknown flow %0d", fc_unpin_flow));
        if (refusal) begin
          // a refused held frame, settled by the reference already
          if (!refused_by_id.exists(pkt) || refused_by_id[pkt].size() == 0)
            fail($sformatf("refusal unpin of packet %0d, which is not a settled refusal", pkt));
          frame = refused_by_id[pkt].pop_front();
          if (frame.slot != slot)
            fail($sformatf("refusal of frame %0d unpins flow %0d", frame.serial, fc_unpin_flow));
          resolve(frame);
        end else begin
        if (model_queue[slot].size() == 0)
          fail($sformatf("unpin of flow %0d with no queued packet", fc_unpin_flow));
        frame = model_queue[slot].pop_front();
        if (frame.id != pkt)
          fail($sformatf("packet %0d unpins flow %0d, expected frame %0d (packet %0d)", pkt,
                         fc_unpin_flow, frame.serial, frame.id));
        if (!frame.vd_sent)
          fail($sformatf(
               "frame %0d of flow %0d left before its verdict", frame.serial, fc_unpin_flow));
        // A coded drop of el_tcp counts DROP_BLOCKED behind a block and its
        // code's counter otherwise. A conflict counts EVASION unless the
        // frame is dropped behind a block, whatever its verdict.
        conflict = frame.evasion;
        if (conflict && blocked[slot]) evasion_blocked++;
        else if (conflict) expected_evasion++;
        if (frame.coded_drop && blocked[slot]) begin
          expected_drop_blocked++;
          coded_blocked[frame.drop_code]++;
        end else if (frame.coded_drop && frame.drop_code == EL_RETX_OOW) begin
          expected_window++;
        end else if (frame.coded_drop && frame.drop_code == EL_RETX_REFUSED) begin
          expected_refused++;
        end else if (frame.coded_drop) begin
        end else if (frame.verdict == EL_VERDICT_FWD && !blocked[slot]) begin
          fwd_order[slot].push_back(frame);
          expected_tx++;
        end else if (frame.verdict == EL_VERDICT_FWD) begin
          expected_drop_blocked++;
          blocked_with_fwd++;
          if (frame.late) late_drops++;
        end
        if (frame.verdict == EL_VERDICT_BLOCK) blocked[slot] = 1'b1;
        // The frame that ends its flow lifts the block for the frames after it
        if (frame.ends) begin
          if (blocked[slot] && model_queue[slot].size() != 0) end_lifts++;
          blocked[slot] = 1'b0;
        end
        // Places behind the frame leave with it
        passed = pass_places(3'(slot));
        // A block outlives the empty queue. Half the time el_fcache fills
        // the handle with another flow, which lifts it. As in el_fcache, no
        // frame of the flow may be on its way from el_tcp at the fill, and
        // none is presented in the cycle of the fill. A place that has just
        // left may still be in the release pipeline, so no fill follows it.
        if (model_queue[slot].size() == 0) begin
          if (blocked[slot] && !tcp_presents(slot) && passed == 0 &&
              $urandom_range(0, 1) == 0) begin
            install_valid <= 1'b1;
            install_flow  <= 11'(flow_ids[slot]);
            install_slot = $bits(install_slot)'(slot);
            blocked[slot] = 1'b0;
            paused[slot]  = 1'b1;
            install_clears++;
          end else begin
            paused[slot] = 1'b0;
          end
        end
        resolve(frame);
        match_order(3'(slot));
        end
      end
      fc_unpin_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Kind of each unpin that el_pbuf_dispatch queues: a frame that leaves its
  // flow queue or a refused held frame, with its packet id
  always @(posedge clk) begin
    if (rst_n && in_test && u_dut.u_dispatch.u_unpin.in_valid) begin
      unpin_refusal.push_back(u_dut.u_dispatch.disp_refusal_s1);
      unpin_pkt.push_back(int'(u_dut.u_dispatch.disp_pkt_s1));
    end
  end

  // ==========================================================================
  // Egress monitor
  // ==========================================================================
  byte unsigned out_bytes   [$];
  int           out_port;
  int           egress_gaps;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      out_bytes.delete();
    end else begin
      if (out_bytes.size() != 0 && !m_axis_tvalid) egress_gaps++;
      if (m_axis_tvalid && m_axis_tready) begin
        int count;
        count = 0;
        last_progress = cycle;
        while (count < 16 && m_axis_tkeep[count]) count++;
        if (m_axis_tkeep != 16'(~(17'h1ffff << count))) fail("egress keep not contiguous");
        if (!m_axis_tlast && count != 16) fail("egress beat short before tlast");
        if (m_axis_tuser[EL_TUSER_ERR]) fail("egress error bit set");
        if (out_bytes.size() != 0 && int'(m_axis_tuser[3:0]) != out_port)
          fail("egress port changed within a frame");
        out_port = int'(m_axis_tuser[3:0]);
        for (int byte_index = 0; byte_index < count; byte_index++)
        out_bytes.push_back(m_axis_tdata[byte_index*8+:8]);
        if (m_axis_tlast) begin
          int serial;
          pb_frame frame;
          serial = {out_bytes[3], out_bytes[2], out_bytes[1], out_bytes[0]};
          if (!by_serial.exists(serial))
            fail($sformatf("egress frame with unknown serial %0d", serial));
          frame = by_serial[serial];
          if (frame.left) fail($sformatf("frame %0d left twice", serial));
          if (frame.oversize || frame.verdict != EL_VERDICT_FWD || !frame.vd_sent)
            fail($sformatf("frame %0d left without a forward verdict", serial));
          if (out_bytes.size() != frame.len)
            fail($sformatf(
                 "frame %0d left with %0d bytes, expected %0d", serial, out_bytes.size(), frame.len
                 ));
          foreach (out_bytes[index])
          if (out_bytes[index] != frame.data[index])
            fail($sformatf(
                 "frame %0d byte %0d is %02h, expected %02h",
                 serial,
                 index,
                 out_bytes[index],
                 frame.data[index]
                 ));
          if (out_port != frame.port)
            fail($sformatf("frame %0d left on port %0d", serial, out_port));
          frame.left = 1'b1;
          seen_tx++;
          seen_tx_bytes += longint'(frame.len);
          if (frame.tracked) begin
            egress_order[frame.slot].push_back(frame);
            match_order(3'(frame.slot));
          end
          out_bytes.delete();
        end
      end
      if (cycle >= stall_from && cycle < stall_to) m_axis_tready <= 1'b0;
      else m_axis_tready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Counters and buffer pressure
  always @(posedge clk) begin
    if (rst_n && in_test) begin
      if (cnt_inc[0]) begin
        counted_tx++;
        counted_tx_bytes += longint'(cnt_bytes);
      end
      if (cnt_inc[1]) counted_drop_blocked++;
      if (cnt_inc[3]) counted_window++;
      if (cnt_inc[4]) counted_evasion++;
      if (cnt_inc[4] && u_dut.u_dispatch.disp_hold_done_s1) count_held_evasion();
      if (u_dut.u_dispatch.disp_hold_first_s1 &&
          held_by_id.exists(int'(u_dut.u_dispatch.disp_pkt_s1)))
        held_by_id[int'(u_dut.u_dispatch.disp_pkt_s1)].answered_first =
            u_dut.u_dispatch.disp_answer_s1;
      if (cnt_inc[5]) counted_refused++;
      // no frame is marked as a retransmission here
      if (cnt_inc[2]) fail("RETRANS counted without a retransmission");
      if (u_dut.link_write && u_dut.u_rsm_rd.rd_known &&
          u_dut.link_write_cell == u_dut.u_rsm_rd.rd_known_cell)
        forgets++;
      if (prs_valid && !prs_ready && u_dut.pbuf_avail < EL_PBUF_ADMIT_PRS) stall_cycles++;
      else if (prs_valid && !prs_ready) ingress_waits++;
      if (int'(u_dut.u_free.free_count) < min_avail) min_avail = int'(u_dut.u_free.free_count);
    end
  end

  // Closed in reset
  always @(posedge clk) begin
    if (!rst_n && (prs_ready || tcp_ready || act_ready || prs_vd_ready || rsm_vd_ready ||
                   rsm_wr_ready || rd_ready[0] || rd_ready[1] || m_axis_tvalid ||
                   fc_unpin_valid || prs_id_valid || rsm_id_valid || rsp_valid[0] ||
                   rsp_valid[1]))
      fail("a port is open in reset");
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) fail("cycle limit reached");
    if (in_test && cycle - last_progress > PROGRESS_LIMIT)
      fail($sformatf(
           "no progress for %0d cycles (%0d of %0d resolved, %0d to el_tcp, %0d to el_act, %0d queued in flow 0, paused %0d, next round frame %0d, %0d and %0d to write)",
           PROGRESS_LIMIT,
           resolved_count,
           frames_total,
           tcp_queue.size(),
           act_pool.size(),
           model_queue[0].size(),
           paused[0], round_next, prs_todo.size(), rsm_todo.size()
           ));
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic clear_state();
    by_serial.delete();
    prs_todo.delete();
    rsm_todo.delete();
    prs_wait_id.delete();
    rsm_wait_id.delete();
    tcp_queue.delete();
    act_pool.delete();
    prs_vd_pool.delete();
    rsm_vd_pool.delete();
    live_id.delete();
    held_by_id.delete();
    refused_by_id.delete();
    unpin_refusal.delete();
    unpin_pkt.delete();
    round_frames.delete();
    round_next = generated;
    for (int port = 0; port < 2; port++) read_jobs[port].delete();
    for (int slot = 0; slot < FLOW_SLOTS; slot++) begin
      model_queue[slot].delete();
      fwd_order[slot].delete();
      egress_order[slot].delete();
      blocked[slot] = 1'b0;
      paused[slot]  = 1'b0;
    end
    stored_count          = 0;
    resolved_count        = 0;
    expected_tx           = 0;
    seen_tx               = 0;
    expected_drop_blocked = 0;
    expected_window       = 0;
    counted_window        = 0;
    expected_refused      = 0;
    counted_refused       = 0;
    expected_evasion      = 0;
    counted_evasion       = 0;
    evasion_blocked       = 0;
    foreach (coded_blocked[code]) coded_blocked[code] = 0;
    counted_tx            = 0;
    counted_drop_blocked  = 0;
    counted_tx_bytes      = 0;
    seen_tx_bytes         = 0;
    unpins                = 0;
    tracked_count         = 0;
    block_verdicts        = 0;
    blocked_with_fwd      = 0;
    end_lifts             = 0;
    late_drops            = 0;
    install_clears        = 0;
    places_passed         = 0;
    places_behind         = 0;
    refusals              = 0;
    refusals_early        = 0;
    refusals_late_block   = 0;
    answers_first         = 0;
    kept_counted          = 0;
    kept_blocked          = 0;
    foreach (kept_cases[first, behind]) kept_cases[first][behind] = 0;
    late_round            = 0;
    forgets               = 0;
    ingress_waits         = 0;
    stall_cycles          = 0;
    min_avail             = EL_CELLS;
    reads_done            = 0;
    egress_gaps           = 0;
  endtask

  initial begin
    int wait_cycles;
    if (!$value$plusargs("frames=%d", frames_total)) frames_total = 1200;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 80;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 85;
    if (!$value$plusargs("block=%d", block_percent)) block_percent = 12;
    if (!$value$plusargs("flows=%d", flows_used)) flows_used = FLOW_SLOTS;
    if (!$value$plusargs("stall_from=%d", stall_from)) stall_from = 0;
    if (!$value$plusargs("stall_to=%d", stall_to)) stall_to = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    clk   = 1'b0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    in_test = 1'b0;
    cycle = 0;
    generated = 0;
    max_read_latency = 0;
    clear_state();

    repeat (5) @(posedge clk);
    generate_frames();
    in_test = 1'b1;
    last_progress = cycle;
    #0.5 rst_n = 1'b1;

    // Reset under traffic, then a full run from a fresh reference
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      #0.5 rst_n = 1'b0;
      in_test = 1'b0;
      repeat (3) @(posedge clk);
      clear_state();
      generate_frames();
      in_test = 1'b1;
      last_progress = cycle;
      #0.5 rst_n = 1'b1;
    end

    // Every frame resolved and every forwarded frame seen
    wait_cycles = 0;
    while (resolved_count < frames_total || seen_tx < expected_tx) @(posedge clk);
    while (!idle && wait_cycles < 5000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);

    // Final checks
    if (!idle) fail("unit not idle after the last frame");
    if (seen_tx != expected_tx)
      fail($sformatf("%0d frames left, %0d expected", seen_tx, expected_tx));
    if (counted_tx != seen_tx)
      fail($sformatf("TX_FRAMES counted %0d, seen %0d", counted_tx, seen_tx));
    if (counted_tx_bytes != seen_tx_bytes)
      fail($sformatf("TX bytes counted %0d, seen %0d", counted_tx_bytes, seen_tx_bytes));
    if (counted_drop_blocked != expected_drop_blocked)
      fail($sformatf(
           "DROP_BLOCKED counted %0d, expected %0d", counted_drop_blocked, expected_drop_blocked));
    if (counted_window != expected_window)
      fail($sformatf("OUT_OF_WINDOW counted %0d, expected %0d", counted_window, expected_window));
    if (counted_refused != expected_refused)
      fail($sformatf("HOLD_REFUSED counted %0d, expected %0d", counted_refused, expected_refused));
    if (counted_evasion != expected_evasion)
      fail($sformatf("EVASION counted %0d, expected %0d", counted_evasion, expected_evasion));
    if ((mode == 2 || mode == 4) && (coded_blocked[EL_RETX_OOW] == 0 ||
        coded_blocked[EL_RETX_CONFLICT] == 0))
      fail($sformatf("coded drops of el_tcp behind a block: %0d out of window, %0d conflicts",
                     coded_blocked[EL_RETX_OOW], coded_blocked[EL_RETX_CONFLICT]));
    if ((mode == 2 || mode == 5) && coded_blocked[EL_RETX_REFUSED] == 0)
      fail("no refused held frame behind a block");
    if ((mode == 0 || mode == 2 || mode == 5) && (refusals_early == 0 || answers_first == 0))
      fail($sformatf("%0d refusals before their place left, %0d stores answered before the place",
                     refusals_early, answers_first));
    if (mode == 5 && refusals_late_block == 0)
      fail("no refusal of a frame ahead of a block frame while its verdict was pending");
    if ((mode == 2 || mode == 5) && (kept_counted == 0 || kept_blocked == 0))
      fail($sformatf("kept conflicts: %0d counted, %0d behind a block", kept_counted,
                     kept_blocked));
    // Each held frame that owes EVASION was counted at its settle exactly
    // when its place was clear of a block
    foreach (by_serial[serial]) begin
      automatic pb_frame frame = by_serial[serial];
      automatic bit owes = frame.refused ? frame.refuse_evasion : frame.kept;
      if (frame.place && owes && (frame.evasion_counted == frame.place_behind))
        fail($sformatf("held frame %0d, behind a block %0d, EVASION counted %0d", serial,
                       frame.place_behind, frame.evasion_counted));
      if (frame.place && frame.kept) kept_cases[frame.answered_first][frame.place_behind]++;
    end
    if ((mode == 0 || mode == 3) && kept_counted == 0) fail("no kept conflict counted");
    if (mode == 5 && (kept_cases[0][0] == 0 || kept_cases[0][1] == 0 || kept_cases[1][0] == 0 ||
                      kept_cases[1][1] == 0))
      fail($sformatf(
           "kept conflicts answered after and before the place, clear and behind a block: %0d %0d %0d %0d",
           kept_cases[0][0], kept_cases[0][1], kept_cases[1][0], kept_cases[1][1]));
    if ((mode == 2 || mode == 4) && evasion_blocked == 0)
      fail("no conflict behind a block");
    if (unpins != tracked_count)
      fail($sformatf("%0d unpins for %0d tracked", unpins, tracked_count));
    for (int slot = 0; slot < FLOW_SLOTS; slot++) begin
      if (model_queue[slot].size() != 0 || fwd_order[slot].size() != 0 ||
          egress_order[slot].size() != 0)
        fail($sformatf("flow %0d not drained", flow_ids[slot]));
    end
    if (u_dut.u_free.free_count != 12'(EL_CELLS))
      fail($sformatf("free cells %0d at the end", u_dut.u_free.free_count));
    if (mode == 1 && stall_cycles == 0) fail("ingress was never held back by a full buffer");
    if (mode == 2 && blocked_with_fwd == 0) fail("no forward verdict was dropped by a block");
    if (mode == 2 && end_lifts == 0) fail("no flow end lifted a block ahead of queued frames");
    if (mode == 3 && forgets == 0) fail("no remembered next cell was rewritten");
    if ((mode == 2 || mode == 4) && late_drops == 0)
      fail("no frame entered an empty queue behind a block");
    if ((mode == 2 || mode == 4) && install_clears == 0) fail("no handle fill lifted a block");
    if (mode == 4 && seen_tx == 0) fail("no frame forwarded after a lifted block");
    if (ready_percent == 100 && egress_gaps != 0)
      fail($sformatf("%0d idle cycles inside egress frames", egress_gaps));
    $display(
        "PASS tb_el_pbuf: mode %0d, %0d frames, %0d sent, %0d unpins, %0d blocks, %0d dropped blocked, %0d behind a block that had left, %0d blocks lifted by a flow end, %0d by a handle fill, %0d places (%0d behind a block), %0d refused (%0d before the place left, %0d ahead of a pending block), %0d stores answered first, %0d kept conflicts counted, %0d behind a block (%0d %0d %0d %0d by order and place), %0d full-buffer stall cycles, min free %0d, %0d frames read, %0d remembered next cells rewritten, %0d ingress wait cycles, max read latency %0d, %0d cycles",
        mode, frames_total, seen_tx, unpins, block_verdicts, expected_drop_blocked, late_drops,
        end_lifts, install_clears, places_passed, places_behind, refusals, refusals_early,
        refusals_late_block, answers_first, kept_counted, kept_blocked, kept_cases[0][0],
        kept_cases[0][1], kept_cases[1][0], kept_cases[1][1],
        stall_cycles,
        min_avail, reads_done, forgets, ingress_waits, max_read_latency, cycle);
    $finish;
  end

endmodule

/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */
