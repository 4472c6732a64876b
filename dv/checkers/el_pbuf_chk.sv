// ============================================================================
// el_pbuf_chk.sv : packet buffer handshake and verdict-order checker
// ============================================================================

module el_pbuf_chk (
    input logic         clk,
    input logic         rst_n,
    // ingress and ids
    input logic         prs_valid,
    input logic         prs_ready,
    input logic [148:0] prs_beat,
    input logic         prs_id_valid,
    input logic [ 10:0] prs_id,
    input logic         rsm_wr_valid,
    input logic         rsm_wr_ready,
    input logic [266:0] rsm_word,
    input logic         rsm_id_valid,
    input logic [ 10:0] rsm_id,
    // verdict channels
    input logic         tcp_valid,
    input logic         tcp_ready,
    input logic [ 10:0] tcp_pkt,
    input logic [ 15:0] tcp_payload,
    input logic         tcp_vd_valid,
    input logic         tcp_tracked,
    input logic         tcp_end,
    input logic         act_valid,
    input logic         act_ready,
    input logic [ 10:0] act_pkt,
    input logic [  1:0] act_verdict,
    input logic         prs_vd_valid,
    input logic         prs_vd_ready,
    input logic [ 10:0] prs_vd_pkt,
    input logic [  1:0] prs_vd_verdict,
    input logic         rsm_vd_valid,
    input logic         rsm_vd_ready,
    input logic [ 10:0] rsm_vd_pkt,
    input logic         rsm_vd_kept,
    // read ports
    input logic         dfa_rd_valid,
    input logic         dfa_rd_ready,
    input logic [ 19:0] dfa_rd_payload,
    input logic         dfa_rsp_valid,
    input logic         rsm_rd_valid,
    input logic         rsm_rd_ready,
    input logic [ 19:0] rsm_rd_payload,
    input logic         rsm_rsp_valid,
    // outputs
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [149:0] m_axis_payload,
    input logic         fc_unpin_valid,
    input logic         fc_unpin_ready,
    input logic [ 10:0] fc_unpin_flow,
    // internals
    input logic         rel_valid,
    input logic         rel_ready,
    input logic [ 10:0] rel_pkt,
    input logic         rel_place,
    input logic         rel_answer,
    input logic         rel_behind,
    input logic         rel_kept,
    input logic         count_evasion,
    input logic [ 11:0] avail,
    input logic [ 11:0] free_cells,
    input logic         egress_req,
    input logic         egress_grant,
    input logic         dfa_head,
    input logic         dfa_grant,
    input logic         rsm_head,
    input logic         rsm_grant,
    input logic         dfa_aged,
    input logic         rsm_aged,
    input logic         head_op_s1,
    input logic         head_empty_s1,
    input logic         fill_push,
    input logic         fill_room,
    input logic         link_write,
    input logic [ 10:0] link_write_cell,
    input logic [ 10:0] link_wdata,
    input logic [  1:0] known,
    input logic [  1:0] known_fresh,
    input logic [ 21:0] known_cell,
    input logic [ 21:0] known_next
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  el_hs_chk #(
      .WIDTH(149)
  ) u_prs_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(prs_valid),
      .ready(prs_ready),
      .payload(prs_beat)
  );
  el_hs_chk #(
      .WIDTH(267)
  ) u_rsm_wr_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rsm_wr_valid),
      .ready(rsm_wr_ready),
      .payload(rsm_word)
  );
  el_hs_chk #(
      .WIDTH(27)
  ) u_tcp_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(tcp_valid),
      .ready(tcp_ready),
      .payload({tcp_pkt, tcp_payload})
  );
  el_hs_chk #(
      .WIDTH(13)
  ) u_act_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(act_valid),
      .ready(act_ready),
      .payload({act_pkt, act_verdict})
  );
  el_hs_chk #(
      .WIDTH(13)
  ) u_prs_vd_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(prs_vd_valid),
      .ready(prs_vd_ready),
      .payload({prs_vd_pkt, prs_vd_verdict})
  );
  el_hs_chk #(
      .WIDTH(12)
  ) u_rsm_vd_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rsm_vd_valid),
      .ready(rsm_vd_ready),
      .payload({rsm_vd_kept, rsm_vd_pkt})
  );
  el_hs_chk #(
      .WIDTH(20)
  ) u_dfa_rd_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dfa_rd_valid),
      .ready(dfa_rd_ready),
      .payload(dfa_rd_payload)
  );
  el_hs_chk #(
      .WIDTH(20)
  ) u_rsm_rd_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rsm_rd_valid),
      .ready(rsm_rd_ready),
      .payload(rsm_rd_payload)
  );
  el_hs_chk #(
      .WIDTH(150)
  ) u_m_axis_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .payload(m_axis_payload)
  );
  el_hs_chk #(
      .WIDTH(11)
  ) u_unpin_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fc_unpin_valid),
      .ready(fc_unpin_ready),
      .payload(fc_unpin_flow)
  );

  // ==========================================================================
  // Packet states
  // ==========================================================================
  // Stored: id returned. Queued: enqueued by el_tcp without a verdict.
  // Decided: verdict known. Free: released to egress or the drop walker.
  localparam logic [1:0] PKT_FREE = 2'd0;
  localparam logic [1:0] PKT_STORED = 2'd1;
  localparam logic [1:0] PKT_QUEUED = 2'd2;
  localparam logic [1:0] PKT_DECIDED = 2'd3;

  localparam logic [1:0] VERDICT_FREE = 2'd3;

  logic [1:0] pkt_state[2048];
  // A held frame's place and its answer each leave as a release of their
  // own, in either order. el_rsm frees an ingress frame only to answer a
  // hold, and a re-injected one when it could not release it.
  logic pkt_ingress[2048];
  logic pkt_placed[2048];
  logic pkt_answered[2048];
  logic pkt_place_out[2048];
  logic pkt_answer_out[2048];
  // A stored hold, its kept bit, and the blocked bit that its place saw
  logic pkt_stored[2048];
  logic pkt_kept[2048];
  logic pkt_behind[2048];
  logic tcp_fire;
  logic tcp_place;
  logic tcp_answer;
  logic act_fire;
  logic prs_vd_fire;
  logic rsm_vd_fire;
  logic rsm_answer;
  logic rel_fire;
  logic rel_held;
  logic rel_done;

  assign tcp_fire    = tcp_valid && tcp_ready;
  assign act_fire    = act_valid && act_ready;
  assign prs_vd_fire = prs_vd_valid && prs_vd_ready;
  assign rsm_vd_fire = rsm_vd_valid && rsm_vd_ready;
  assign rel_fire    = rel_valid && rel_ready;
  assign tcp_place   = tcp_fire && tcp_tracked && tcp_vd_valid &&
      (tcp_payload[1:0] == VERDICT_FREE);
  assign tcp_answer  = tcp_fire && !tcp_tracked && tcp_vd_valid &&
      (tcp_payload[1:0] == VERDICT_FREE);
  assign rsm_answer  = rsm_vd_fire && pkt_ingress[rsm_vd_pkt];
  assign rel_held    = rel_fire && (rel_place || (rel_answer && pkt_ingress[rel_pkt]));
  assign rel_done    = rel_held &&
      (rel_place ? pkt_answer_out[rel_pkt] : pkt_place_out[rel_pkt]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 2048; index++) begin
        pkt_state[index]      <= PKT_FREE;
        pkt_ingress[index]    <= 1'b0;
        pkt_placed[index]     <= 1'b0;
        pkt_answered[index]   <= 1'b0;
        pkt_place_out[index]  <= 1'b0;
        pkt_answer_out[index] <= 1'b0;
        pkt_stored[index]     <= 1'b0;
        pkt_kept[index]       <= 1'b0;
        pkt_behind[index]     <= 1'b0;
      end
    end else begin
      if (prs_id_valid) begin
        pkt_state[prs_id]   <= PKT_STORED;
        pkt_ingress[prs_id] <= 1'b1;
      end
      if (rsm_id_valid) begin
        pkt_state[rsm_id]   <= PKT_STORED;
        pkt_ingress[rsm_id] <= 1'b0;
      end
      if (tcp_answer) pkt_answered[tcp_pkt] <= 1'b1;
      else if (tcp_fire) pkt_state[tcp_pkt] <= tcp_vd_valid ? PKT_DECIDED : PKT_QUEUED;
      if (tcp_place) pkt_placed[tcp_pkt] <= 1'b1;
      if (act_fire) pkt_state[act_pkt] <= PKT_DECIDED;
      if (prs_vd_fire) pkt_state[prs_vd_pkt] <= PKT_DECIDED;
      if (rsm_answer) begin
        pkt_answered[rsm_vd_pkt] <= 1'b1;
        pkt_stored[rsm_vd_pkt]   <= 1'b1;
        pkt_kept[rsm_vd_pkt]     <= rsm_vd_kept;
      end else if (rsm_vd_fire) begin
        pkt_state[rsm_vd_pkt] <= PKT_DECIDED;
      end
      if (rel_done || (rel_fire && !rel_held)) begin
        pkt_state[rel_pkt]      <= PKT_FREE;
        pkt_placed[rel_pkt]     <= 1'b0;
        pkt_answered[rel_pkt]   <= 1'b0;
        pkt_place_out[rel_pkt]  <= 1'b0;
        pkt_answer_out[rel_pkt] <= 1'b0;
        pkt_stored[rel_pkt]     <= 1'b0;
        pkt_kept[rel_pkt]       <= 1'b0;
        pkt_behind[rel_pkt]     <= 1'b0;
      end else if (rel_held && rel_place) begin
        pkt_place_out[rel_pkt] <= 1'b1;
        pkt_behind[rel_pkt]    <= rel_behind;
      end else if (rel_held) begin
        pkt_answer_out[rel_pkt] <= 1'b1;
      end
    end
  end

  // Ids only for free cells
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_id_valid |-> pkt_state[prs_id] == PKT_FREE)
  else $error("el_pbuf_chk: ingress id %0d still in use", prs_id);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsm_id_valid |-> pkt_state[rsm_id] == PKT_FREE)
  else $error("el_pbuf_chk: re-injection id %0d still in use", rsm_id);

  // el_tcp names stored frames only, and refuses a placed frame once
  assert property (@(posedge clk) disable iff (!rst_n)
                   tcp_fire && !tcp_answer |-> pkt_state[tcp_pkt] == PKT_STORED)
  else $error("el_pbuf_chk: el_tcp packet %0d not stored or already enqueued", tcp_pkt);

  assert property (@(posedge clk) disable iff (!rst_n)
                   tcp_answer |-> pkt_placed[tcp_pkt] && !pkt_answered[tcp_pkt])
  else $error("el_pbuf_chk: el_tcp refusal of packet %0d without a place", tcp_pkt);

  // Only a tracked frame ends its flow
  assert property (@(posedge clk) disable iff (!rst_n) tcp_fire && tcp_end |-> tcp_tracked)
  else $error("el_pbuf_chk: flow end on untracked packet %0d", tcp_pkt);

  // el_act verdicts come after the enqueue, once
  assert property (@(posedge clk) disable iff (!rst_n)
                   act_fire |-> pkt_state[act_pkt] == PKT_QUEUED)
  else $error("el_pbuf_chk: el_act verdict for packet %0d not awaiting one", act_pkt);

  // el_prs verdicts name frames el_tcp never enqueued, and el_rsm answers a
  // hold once or frees a re-injected frame that el_tcp never named
  assert property (@(posedge clk) disable iff (!rst_n)
                   prs_vd_fire |-> pkt_state[prs_vd_pkt] == PKT_STORED)
  else $error("el_pbuf_chk: el_prs verdict for packet %0d not stored or enqueued", prs_vd_pkt);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsm_vd_fire |-> (rsm_answer ? !pkt_answered[rsm_vd_pkt] :
                                    (pkt_state[rsm_vd_pkt] == PKT_STORED)))
  else $error("el_pbuf_chk: el_rsm free for packet %0d not stored or enqueued", rsm_vd_pkt);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(tcp_answer && rsm_answer && (tcp_pkt == rsm_vd_pkt)))
  else $error("el_pbuf_chk: packet %0d answered twice", tcp_pkt);

  // Release only with a verdict, and the place and answer of a held frame
  // once each
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_fire && !rel_held |-> pkt_state[rel_pkt] == PKT_DECIDED)
  else $error("el_pbuf_chk: packet %0d released without a verdict", rel_pkt);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_held |-> (rel_place ? ((pkt_state[rel_pkt] == PKT_DECIDED) &&
                                              pkt_placed[rel_pkt] && !pkt_place_out[rel_pkt]) :
                                 (pkt_answered[rel_pkt] && !pkt_answer_out[rel_pkt])))
  else $error("el_pbuf_chk: place or answer of held packet %0d released twice", rel_pkt);

  // ==========================================================================
  // Kept conflicts
  // ==========================================================================
  // el_rsm marks only a hold that it stored, the answer's release carries
  // the mark, and the frame counts EVASION once, in the cycle after the
  // later of its place and its answer leaves, unless the place was behind a
  // block. Whatever happens to the stored segment later, it counts no more.
  logic settle_stored;
  logic settle_behind;
  logic settle_kept;
  logic expect_evasion;
  logic expect_none;

  assign settle_stored = rel_done && pkt_stored[rel_pkt];
  assign settle_behind = rel_place ? rel_behind : pkt_behind[rel_pkt];
  assign settle_kept   = rel_place ? pkt_kept[rel_pkt] : rel_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_evasion <= 1'b0;
      expect_none    <= 1'b0;
    end else begin
      expect_evasion <= settle_stored && settle_kept && !settle_behind;
      expect_none    <= settle_stored && !(settle_kept && !settle_behind);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rsm_vd_fire && rsm_vd_kept |-> rsm_answer)
  else $error("el_pbuf_chk: kept mark on a free of re-injected packet %0d", rsm_vd_pkt);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_fire |-> (rel_kept == (rel_held && !rel_place && pkt_kept[rel_pkt])))
  else $error("el_pbuf_chk: release of packet %0d with kept mark %0d", rel_pkt, rel_kept);

  assert property (@(posedge clk) disable iff (!rst_n) expect_evasion |-> count_evasion)
  else $error("el_pbuf_chk: kept conflict settled without EVASION");

  assert property (@(posedge clk) disable iff (!rst_n) expect_none |-> !count_evasion)
  else $error("el_pbuf_chk: EVASION counted for a stored hold that owes none");

  // ==========================================================================
  // Cells, egress and release engine
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) free_cells <= 12'd2048)
  else $error("el_pbuf_chk: free cell count %0d above the cell count", free_cells);

  assert property (@(posedge clk) disable iff (!rst_n) avail <= free_cells)
  else $error("el_pbuf_chk: reserved cells exceed the free pool");

  assert property (@(posedge clk) disable iff (!rst_n) egress_req |-> egress_grant)
  else $error("el_pbuf_chk: egress read refused by its bank");

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !m_axis_payload[149])
  else $error("el_pbuf_chk: egress error bit set");

  // A handle fill always finds room in the dispatch stage's fill queue
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_room)
  else $error("el_pbuf_chk: handle fill lost at the drop bits");

  assert property (@(posedge clk) disable iff (!rst_n) head_op_s1 |-> !head_empty_s1)
  else $error("el_pbuf_chk: released head of an empty flow queue");

  // Re-injected words: full but the last, at most 64 per frame
  logic [6:0] rsm_words;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsm_words <= 7'd0;
    end else if (rsm_wr_valid && rsm_wr_ready) begin
      rsm_words <= rsm_word[262] ? 7'd0 : rsm_words + 7'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsm_wr_valid |-> (rsm_word[261:256] != 6'd0) && (rsm_word[261:256] <= 6'd32) &&
                   (rsm_word[262] || rsm_word[261:256] == 6'd32) && (rsm_words < 7'd64))
  else $error("el_pbuf_chk: re-injection word size or frame length out of range");

  // ==========================================================================
  // Remembered next cells of the read ports match the link table
  // ==========================================================================
  logic [10:0] link_shadow      [2048];
  logic        link_shadow_valid[2048];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 2048; index++) link_shadow_valid[index] <= 1'b0;
    end else if (link_write) begin
      link_shadow[link_write_cell]       <= link_wdata;
      link_shadow_valid[link_write_cell] <= 1'b1;
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_known
    assert property (@(posedge clk) disable iff (!rst_n)
                     known[port] && !known_fresh[port] &&
                     link_shadow_valid[known_cell[port*11+:11]] |->
                     known_next[port*11+:11] == link_shadow[known_cell[port*11+:11]])
    else $error("el_pbuf_chk: read port %0d keeps a stale next cell for cell %0d", port,
                known_cell[port*11+:11]);
  end

  // ==========================================================================
  // Read responses follow requests
  // ==========================================================================
  logic [3:0] dfa_outstanding;
  logic [3:0] rsm_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfa_outstanding <= 4'd0;
      rsm_outstanding <= 4'd0;
    end else begin
      dfa_outstanding <= dfa_outstanding + 4'(dfa_rd_valid && dfa_rd_ready) - 4'(dfa_rsp_valid);
      rsm_outstanding <= rsm_outstanding + 4'(rsm_rd_valid && rsm_rd_ready) - 4'(rsm_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) dfa_rsp_valid |-> dfa_outstanding != 0)
  else $error("el_pbuf_chk: payload response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) rsm_rsp_valid |-> rsm_outstanding != 0)
  else $error("el_pbuf_chk: block-copy response without a request");

  // ==========================================================================
  // Read wait and latency bounds
  // ==========================================================================
  localparam int EGRESS_RUN_MAX = 5;
  localparam int DFA_WAIT_MAX = 13;
  localparam int RSM_WAIT_MAX = 19;
  localparam longint DFA_LATENCY_MAX = 2 * DFA_WAIT_MAX + 3;
  localparam longint RSM_LATENCY_MAX = 2 * RSM_WAIT_MAX + 3;

  int egress_run;
  int dfa_wait;
  int rsm_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_run <= 0;
      dfa_wait   <= 0;
      rsm_wait   <= 0;
    end else begin
      egress_run <= egress_req ? egress_run + 1 : 0;
      dfa_wait   <= (dfa_head && !dfa_grant) ? dfa_wait + 1 : 0;
      rsm_wait   <= (rsm_head && !rsm_grant) ? rsm_wait + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) egress_req |-> egress_run < EGRESS_RUN_MAX)
  else $error("el_pbuf_chk: egress issues in more than %0d consecutive cycles", EGRESS_RUN_MAX);

  assert property (@(posedge clk) disable iff (!rst_n)
                   dfa_head && !dfa_grant |-> dfa_wait < DFA_WAIT_MAX)
  else $error("el_pbuf_chk: payload read refused for more than %0d cycles", DFA_WAIT_MAX);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rsm_head && !rsm_grant |-> rsm_wait < RSM_WAIT_MAX)
  else $error("el_pbuf_chk: block-copy read refused for more than %0d cycles", RSM_WAIT_MAX);

  cover property (@(posedge clk) disable iff (!rst_n) dfa_aged && dfa_grant);
  cover property (@(posedge clk) disable iff (!rst_n) rsm_aged && rsm_grant);

  // Request to response, one accept cycle kept per outstanding request
  longint read_cycle;
  longint dfa_accepted[$];
  longint rsm_accepted[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cycle <= 0;
      dfa_accepted.delete();
      rsm_accepted.delete();
    end else begin
      read_cycle <= read_cycle + 1;
      if (dfa_rsp_valid && dfa_accepted.size() != 0) begin
        assert (read_cycle - dfa_accepted[0] <= DFA_LATENCY_MAX)
        else $error("el_pbuf_chk: payload read answered after %0d cycles",
                    read_cycle - dfa_accepted[0]);
        void'(dfa_accepted.pop_front());
      end
      if (rsm_rsp_valid && rsm_accepted.size() != 0) begin
        assert (read_cycle - rsm_accepted[0] <= RSM_LATENCY_MAX)
        else $error("el_pbuf_chk: block-copy read answered after %0d cycles",
                    read_cycle - rsm_accepted[0]);
        void'(rsm_accepted.pop_front());
      end
      if (dfa_rd_valid && dfa_rd_ready) dfa_accepted.push_back(read_cycle);
      if (rsm_rd_valid && rsm_rd_ready) rsm_accepted.push_back(read_cycle);
    end
  end

endmodule

bind el_pbuf el_pbuf_chk u_el_pbuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .prs_valid     (prs_valid),
    .prs_ready     (prs_ready),
    .prs_beat      ({prs_port, prs_last, prs_keep, prs_data}),
    .prs_id_valid  (prs_id_valid),
    .prs_id        (prs_id),
    .rsm_wr_valid  (rsm_wr_valid),
    .rsm_wr_ready  (rsm_wr_ready),
    .rsm_word      ({rsm_wr_port, rsm_wr_last, rsm_wr_bytes, rsm_wr_data}),
    .rsm_id_valid  (rsm_id_valid),
    .rsm_id        (rsm_id),
    .tcp_valid     (tcp_valid),
    .tcp_ready     (tcp_ready),
    .tcp_pkt       (tcp_pkt),
    .tcp_payload   ({tcp_flow, tcp_end, tcp_tracked, tcp_vd_valid, tcp_verdict}),
    .tcp_vd_valid  (tcp_vd_valid),
    .tcp_tracked   (tcp_tracked),
    .tcp_end       (tcp_end),
    .act_valid     (act_valid),
    .act_ready     (act_ready),
    .act_pkt       (act_pkt),
    .act_verdict   (act_verdict),
    .prs_vd_valid  (prs_vd_valid),
    .prs_vd_ready  (prs_vd_ready),
    .prs_vd_pkt    (prs_vd_pkt),
    .prs_vd_verdict(prs_vd_verdict),
    .rsm_vd_valid  (rsm_vd_valid),
    .rsm_vd_ready  (rsm_vd_ready),
    .rsm_vd_pkt    (rsm_vd_pkt),
    .rsm_vd_kept   (rsm_vd_kept),
    .dfa_rd_valid  (dfa_rd_valid),
    .dfa_rd_ready  (dfa_rd_ready),
    .dfa_rd_payload({dfa_rd_tag, dfa_rd_word, dfa_rd_cell}),
    .dfa_rsp_valid (dfa_rsp_valid),
    .rsm_rd_valid  (rsm_rd_valid),
    .rsm_rd_ready  (rsm_rd_ready),
    .rsm_rd_payload({rsm_rd_tag, rsm_rd_word, rsm_rd_cell}),
    .rsm_rsp_valid (rsm_rsp_valid),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_payload({m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata}),
    .fc_unpin_valid(fc_unpin_valid),
    .fc_unpin_ready(fc_unpin_ready),
    .fc_unpin_flow (fc_unpin_flow),
    .rel_valid     (rel_valid),
    .rel_ready     (rel_ready),
    .rel_pkt       (rel[10:0]),
    .rel_place     (rel[EL_PBUF_RL_PLACE]),
    .rel_answer    (rel[EL_PBUF_RL_ANSWER]),
    .rel_behind    (rel[EL_PBUF_RL_BEHIND]),
    .rel_kept      (rel[EL_PBUF_RL_KEPT]),
    .count_evasion (count_evasion),
    .avail         (pbuf_avail),
    .free_cells    (free_cells),
    .egress_req    (bank_req_valid[0]),
    .egress_grant  (bank_grant[0]),
    .dfa_head      (bank_req_valid[3]),
    .dfa_grant     (bank_grant[3]),
    .rsm_head      (bank_req_valid[4]),
    .rsm_grant     (bank_grant[4]),
    .dfa_aged      (bank_req_aged[3]),
    .rsm_aged      (bank_req_aged[4]),
    .head_op_s1    (u_rel.rel_head_s1),
    .head_empty_s1 (u_rel.rel_empty_s1),
    .fill_push     (u_dispatch.u_fill.in_valid),
    .fill_room     (u_dispatch.u_fill.in_ready),
    .link_write    (u_banks.link_write),
    .link_write_cell(u_banks.link_write_cell),
    .link_wdata    (u_banks.link_wdata),
    .known         ({u_rsm_rd.rd_known, u_dfa_rd.rd_known}),
    .known_fresh   ({u_rsm_rd.rd_link_s1, u_dfa_rd.rd_link_s1}),
    .known_cell    ({u_rsm_rd.rd_known_cell, u_dfa_rd.rd_known_cell}),
    .known_next    ({u_rsm_rd.rd_known_next, u_dfa_rd.rd_known_next})
);
