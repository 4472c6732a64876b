// ============================================================================
// el_pbuf_rel_chk.sv : packet buffer release order against a flow model
// ============================================================================

module el_pbuf_rel_chk #(
    parameter int CELLS         = 2048,
    parameter int PKT_WIDTH     = 11,
    parameter int FLOWS         = 2048,
    parameter int FLOW_WIDTH    = 11,
    parameter int RELEASE_BOUND = 9,
    parameter bit ASSUME_INPUTS = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    // el_tcp packets
    input logic                  tcp_valid,
    input logic                  tcp_ready,
    input logic [ PKT_WIDTH-1:0] tcp_pkt,
    input logic [FLOW_WIDTH-1:0] tcp_flow,
    input logic                  tcp_tracked,
    input logic                  tcp_vd_valid,
    input logic [           1:0] tcp_verdict,
    input logic                  tcp_end,
    // verdicts and frees
    input logic                  act_valid,
    input logic                  act_ready,
    input logic [ PKT_WIDTH-1:0] act_pkt,
    input logic [           1:0] act_verdict,
    input logic                  prs_vd_valid,
    input logic                  prs_vd_ready,
    input logic [ PKT_WIDTH-1:0] prs_vd_pkt,
    input logic [           1:0] prs_vd_verdict,
    input logic                  rsm_vd_valid,
    input logic                  rsm_vd_ready,
    input logic [ PKT_WIDTH-1:0] rsm_vd_pkt,
    // handle fills
    input logic                  fill_valid,
    input logic [FLOW_WIDTH-1:0] fill_flow,
    // release decisions
    input logic                  rel_valid,
    input logic                  rel_ready,
    input logic [ PKT_WIDTH-1:0] rel_pkt,
    input logic [FLOW_WIDTH-1:0] rel_flow,
    input logic                  rel_unpin,
    input logic                  rel_fwd,
    input logic                  rel_blocked,
    input logic                  rel_answer,
    input logic                  busy,
    // el_tcp and el_act operations taken by the release pipeline
    input logic                  tcp_issue,
    input logic                  act_issue
);

  // ==========================================================================
  // Packet and flow model
  // ==========================================================================
  // A packet is free, queued by el_tcp without a verdict, or decided. Each
  // tracked packet takes the next enqueue number of its flow, and the flow's
  // release number names the packet that must leave next. A flow is blocked
  // from the release of a block verdict until the release of a flow end or
  // a fill of its handle, whether or not packets are queued.
  localparam logic [1:0] PKT_FREE = 2'd0;
  localparam logic [1:0] PKT_QUEUED = 2'd1;
  localparam logic [1:0] PKT_DECIDED = 2'd2;
  localparam logic [1:0] VERDICT_FWD = 2'd0;
  localparam logic [1:0] VERDICT_BLOCK = 2'd2;
  localparam logic [1:0] VERDICT_FREE = 2'd3;
  localparam int SEQ_WIDTH = $clog2(CELLS) + 1;
  localparam int WAIT_WIDTH = $clog2(RELEASE_BOUND + 2);

  logic                                  tcp_fire;
  logic                                  act_fire;
  logic                                  prs_fire;
  logic                                  rsm_fire;
  logic                                  rel_fire;
  logic [     CELLS-1:0][           1:0] pkt_state;
  logic [     CELLS-1:0]                 pkt_tracked;
  logic [     CELLS-1:0][FLOW_WIDTH-1:0] pkt_flow;
  logic [     CELLS-1:0][ SEQ_WIDTH-1:0] pkt_seq;
  logic [     CELLS-1:0][           1:0] pkt_verdict;
  logic [     CELLS-1:0]                 pkt_end;
  logic [     CELLS-1:0]                 pkt_answer;
  logic [     FLOWS-1:0]                 flow_blocked;
  logic [     FLOWS-1:0][ SEQ_WIDTH-1:0] flow_enq;
  logic [     FLOWS-1:0][ SEQ_WIDTH-1:0] flow_rel;
  logic                                  due;
  logic [           1:0]                 rel_state;
  logic                                  rel_tracked;
  logic [FLOW_WIDTH-1:0]                 rel_model_flow;
  logic [ SEQ_WIDTH-1:0]                 rel_seq;
  logic [ SEQ_WIDTH-1:0]                 rel_next_seq;
  logic [           1:0]                 rel_verdict;
  logic                                  rel_end;
  logic                                  rel_was_blocked;
  logic                                  rel_send;
  logic [WAIT_WIDTH-1:0]                 rel_wait;
  logic                                  tcp_place;
  logic                                  tcp_answer;
  logic                                  tcp_extra;
  logic                                  rsm_extra;
  logic                                  rel_extra;
  logic                                  rel_main;
  logic                                  rel_taken_over;

  assign tcp_fire        = tcp_valid && tcp_ready;
  assign act_fire        = act_valid && act_ready;
  assign prs_fire        = prs_vd_valid && prs_vd_ready;
  assign rsm_fire        = rsm_vd_valid && rsm_vd_ready;
  assign rel_fire        = rel_valid && rel_ready;

  // Held frames
  // The place of a held frame is a tracked packet with the free verdict,
  // and el_rsm's free or el_tcp's untracked free verdict answers it. The
  // answer can come while the place is queued, and the place while an
  // answer that came first waits, so the later of the two is kept apart as
  // an extra release of the packet. The proofs send neither early, so the
  // extra release is left out of them.
  assign tcp_place       = tcp_fire && tcp_tracked && tcp_vd_valid && (tcp_verdict == VERDICT_FREE);
  assign tcp_answer      = tcp_fire && !tcp_tracked && tcp_vd_valid &&
      (tcp_verdict == VERDICT_FREE);
  localparam bit EXTRA = !ASSUME_INPUTS;

  assign tcp_extra       = EXTRA && !pkt_answer[tcp_pkt] && (pkt_verdict[tcp_pkt] == VERDICT_FREE) &&
      ((tcp_answer && (pkt_state[tcp_pkt] != PKT_FREE) && pkt_tracked[tcp_pkt]) ||
      (tcp_place && (pkt_state[tcp_pkt] == PKT_DECIDED) && !pkt_tracked[tcp_pkt]));
  assign rsm_extra       = EXTRA && rsm_fire && (((pkt_state[rsm_vd_pkt] != PKT_FREE) &&
      pkt_tracked[rsm_vd_pkt] && (pkt_verdict[rsm_vd_pkt] == VERDICT_FREE) &&
      !pkt_answer[rsm_vd_pkt]) || (tcp_place && (tcp_pkt == rsm_vd_pkt)));
  assign rel_extra       = EXTRA && rel_fire && rel_answer && pkt_answer[rel_pkt];
  assign rel_main        = rel_fire && !rel_extra;
  // A place that comes in the cycle in which its answer leaves is the
  // packet's only release left
  assign rel_taken_over  = rel_main && tcp_extra && tcp_place && (tcp_pkt == rel_pkt);

  assign rel_state       = pkt_state[rel_pkt];
  assign rel_tracked     = pkt_tracked[rel_pkt];
  assign rel_model_flow  = pkt_flow[rel_pkt];
  assign rel_seq         = pkt_seq[rel_pkt];
  assign rel_next_seq    = flow_rel[rel_model_flow];
  assign rel_verdict     = pkt_verdict[rel_pkt];
  assign rel_end         = pkt_end[rel_pkt];

  // Expected outcome of the packet that leaves
  assign rel_was_blocked = rel_tracked && flow_blocked[rel_model_flow];
  assign rel_send        = (rel_verdict == VERDICT_FWD) && !rel_was_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < CELLS; p++) begin
        pkt_state[p]  <= PKT_FREE;
        pkt_answer[p] <= 1'b0;
      end
      for (int f = 0; f < FLOWS; f++) begin
        flow_enq[f] <= '0;
        flow_rel[f] <= '0;
        flow_blocked[f] <= 1'b0;
      end
    end else begin
      if (tcp_fire) begin
        if (!(tcp_extra && tcp_answer)) pkt_state[tcp_pkt] <= tcp_vd_valid ? PKT_DECIDED : PKT_QUEUED;
        if (tcp_extra && !rel_taken_over) pkt_answer[tcp_pkt] <= 1'b1;
        if (tcp_tracked) flow_enq[tcp_flow] <= flow_enq[tcp_flow] + 1'b1;
      end
      if (act_fire) pkt_state[act_pkt] <= PKT_DECIDED;
      if (prs_fire) pkt_state[prs_vd_pkt] <= PKT_DECIDED;
      if (rsm_extra) pkt_answer[rsm_vd_pkt] <= 1'b1;
      else if (rsm_fire) pkt_state[rsm_vd_pkt] <= PKT_DECIDED;
      if (fill_valid) flow_blocked[fill_flow] <= 1'b0;
      if (rel_extra) begin
        pkt_answer[rel_pkt] <= 1'b0;
      end else if (rel_fire && !rel_taken_over) begin
        pkt_state[rel_pkt] <= PKT_FREE;
        if (rel_tracked) begin
          flow_rel[rel_model_flow] <= rel_next_seq + 1'b1;
          flow_blocked[rel_model_flow] <=
              (rel_was_blocked || (rel_verdict == VERDICT_BLOCK)) && !rel_end;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tcp_fire && !(tcp_extra && tcp_answer)) begin
      pkt_tracked[tcp_pkt] <= tcp_tracked;
      pkt_flow[tcp_pkt]    <= tcp_flow;
      pkt_seq[tcp_pkt]     <= flow_enq[tcp_flow];
      pkt_verdict[tcp_pkt] <= tcp_verdict;
      pkt_end[tcp_pkt]     <= tcp_end;
    end
    if (act_fire) pkt_verdict[act_pkt] <= act_verdict;
    if (prs_fire) begin
      pkt_tracked[prs_vd_pkt] <= 1'b0;
      pkt_end[prs_vd_pkt]     <= 1'b0;
      pkt_verdict[prs_vd_pkt] <= prs_vd_verdict;
    end
    if (rsm_fire && !rsm_extra) begin
      pkt_tracked[rsm_vd_pkt] <= 1'b0;
      pkt_end[rsm_vd_pkt]     <= 1'b0;
      pkt_verdict[rsm_vd_pkt] <= 2'd3;
    end
  end

  // A packet is due when its verdict is known and, if tracked, every earlier
  // packet of its flow has left
  always_comb begin
    due = 1'b0;
    for (int p = 0; p < CELLS; p++) begin
      if (pkt_state[p] == PKT_DECIDED) begin
        if (!pkt_tracked[p] || (pkt_seq[p] == flow_rel[pkt_flow[p]])) due = 1'b1;
      end
      if (EXTRA && pkt_answer[p]) due = 1'b1;
    end
  end

  // Release wait
  // A cycle counts while a packet is due and no release is offered. A release
  // that the egress refuses stops the count, and so does a cycle in which the
  // pipeline takes an el_tcp or el_act operation, because those go first and
  // their rate is set outside the block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_wait <= '0;
    end else if (rel_fire || !due) begin
      rel_wait <= '0;
    end else if (!rel_valid && !tcp_issue && !act_issue && (rel_wait != '1)) begin
      rel_wait <= rel_wait + 1'b1;
    end
  end

  // ==========================================================================
  // Rules of the verdict channels
  // ==========================================================================
  // Each packet named once by el_tcp, el_prs or el_rsm, el_act only after
  // el_tcp, and only a tracked packet ends its flow
  if (ASSUME_INPUTS) begin : g_assume
    assume property (@(posedge clk) disable iff (!rst_n)
        !tcp_fire || (pkt_state[tcp_pkt] == PKT_FREE));
    assume property (@(posedge clk) disable iff (!rst_n) !(tcp_fire && tcp_end) || tcp_tracked);
    assume property (@(posedge clk) disable iff (!rst_n)
        !act_fire || (pkt_state[act_pkt] == PKT_QUEUED));
    assume property (@(posedge clk) disable iff (!rst_n)
        !prs_fire || (pkt_state[prs_vd_pkt] == PKT_FREE));
    assume property (@(posedge clk) disable iff (!rst_n)
        !rsm_fire || (pkt_state[rsm_vd_pkt] == PKT_FREE));
    assume property (@(posedge clk) disable iff (!rst_n)
        !(tcp_fire && prs_fire) || (tcp_pkt != prs_vd_pkt));
    assume property (@(posedge clk) disable iff (!rst_n)
        !(tcp_fire && rsm_fire) || (tcp_pkt != rsm_vd_pkt));
    assume property (@(posedge clk) disable iff (!rst_n)
        !(prs_fire && rsm_fire) || (prs_vd_pkt != rsm_vd_pkt));
    assume property (@(posedge clk) disable iff (!rst_n)
        !fill_valid || ((flow_enq[fill_flow] == flow_rel[fill_flow]) &&
                           !(tcp_fire && tcp_tracked && (tcp_flow == fill_flow))));
  end else begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n)
        !tcp_fire || tcp_extra || (pkt_state[tcp_pkt] == PKT_FREE))
    else $error("el_pbuf_rel_chk: el_tcp names packet %0d twice (state %0d, tracked %0d, verdict %0d, answer %0d, offer tracked %0d verdict %0d)", tcp_pkt, pkt_state[tcp_pkt], pkt_tracked[tcp_pkt], pkt_verdict[tcp_pkt], pkt_answer[tcp_pkt], tcp_tracked, tcp_verdict);
    assert property (@(posedge clk) disable iff (!rst_n) !(tcp_fire && tcp_end) || tcp_tracked)
    else $error("el_pbuf_rel_chk: flow end on untracked packet %0d", tcp_pkt);
    assert property (@(posedge clk) disable iff (!rst_n)
        !act_fire || (pkt_state[act_pkt] == PKT_QUEUED))
    else $error("el_pbuf_rel_chk: el_act verdict for packet %0d not awaiting one", act_pkt);
    assert property (@(posedge clk) disable iff (!rst_n)
        !prs_fire || (pkt_state[prs_vd_pkt] == PKT_FREE))
    else $error("el_pbuf_rel_chk: el_prs verdict for named packet %0d", prs_vd_pkt);
    assert property (@(posedge clk) disable iff (!rst_n)
        !rsm_fire || rsm_extra || (pkt_state[rsm_vd_pkt] == PKT_FREE))
    else $error("el_pbuf_rel_chk: el_rsm free for named packet %0d", rsm_vd_pkt);
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tcp_fire && prs_fire) || (tcp_pkt != prs_vd_pkt));
    assert property (@(posedge clk) disable iff (!rst_n)
        !(tcp_fire && rsm_fire) || (tcp_pkt != rsm_vd_pkt) || tcp_place);
    // An extra release is an answer
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rel_fire && pkt_answer[rel_pkt] && !rel_unpin) || rel_answer)
    else $error("el_pbuf_rel_chk: packet %0d released while its answer waits", rel_pkt);
    assert property (@(posedge clk) disable iff (!rst_n)
        !(prs_fire && rsm_fire) || (prs_vd_pkt != rsm_vd_pkt));
    // A handle is filled only after every frame of its old flow has left,
    // which the block kept past an empty queue relies on
    assert property (@(posedge clk) disable iff (!rst_n)
        !fill_valid || ((flow_enq[fill_flow] == flow_rel[fill_flow]) &&
                           !(tcp_fire && tcp_tracked && (tcp_flow == fill_flow))))
    else $error("el_pbuf_rel_chk: handle %0d filled with frames of its flow queued", fill_flow);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Release once, with a verdict
  assert property (@(posedge clk) disable iff (!rst_n)
      !rel_fire || rel_extra || (rel_state == PKT_DECIDED))
  else $error("el_pbuf_rel_chk: packet %0d released without a verdict or twice", rel_pkt);

  // Tracked packets leave in enqueue order of their flow and unpin it
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_main && rel_tracked) ||
      (rel_unpin && (rel_flow == rel_model_flow) && (rel_seq == rel_next_seq)))
  else $error("el_pbuf_rel_chk: packet %0d of flow %0d leaves out of order", rel_pkt, rel_flow);

  // Untracked packets unpin nothing
  assert property (@(posedge clk) disable iff (!rst_n) !(rel_main && !rel_tracked) || !rel_unpin)
  else $error("el_pbuf_rel_chk: untracked packet %0d unpins a flow", rel_pkt);

  // Sent only on a forward verdict
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rel_main && rel_fwd) || (rel_verdict == VERDICT_FWD))
  else $error("el_pbuf_rel_chk: packet %0d sent without a forward verdict", rel_pkt);

  // Never sent while its flow is blocked, and sent on every other forward
  // verdict
  assert property (@(posedge clk) disable iff (!rst_n) !rel_main || (rel_fwd == rel_send))
  else
    $error(
        "el_pbuf_rel_chk: packet %0d of flow %0d sent %0d, blocked %0d",
        rel_pkt,
        rel_model_flow,
        rel_fwd,
        rel_was_blocked
    );

  // Blocked drop flagged only on a forward verdict that the block overrides
  assert property (@(posedge clk) disable iff (!rst_n)
      !rel_main || (rel_blocked == (rel_was_blocked && (rel_verdict == VERDICT_FWD))))
  else $error("el_pbuf_rel_chk: packet %0d blocked drop flag %0d wrong", rel_pkt, rel_blocked);

  // Idle only with no due packet left
  assert property (@(posedge clk) disable iff (!rst_n) busy || !due)
  else $error("el_pbuf_rel_chk: idle while a due packet waits");

  // A due packet is followed by a release within the bound. The longest
  // path is a verdict for a head packet: four stages, the follow-up queue
  // and four stages again, 9 counted cycles before its release is offered.
  // The induction proofs set the bound to 0, which leaves the check out.
  if (RELEASE_BOUND > 0) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n) int'(rel_wait) <= RELEASE_BOUND)
    else $error("el_pbuf_rel_chk: no release for %0d cycles while a packet is due", rel_wait);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  cover property (@(posedge clk) disable iff (!rst_n)
      rel_fire && rel_tracked && tcp_fire && tcp_tracked && (tcp_flow == rel_flow));

  // Second packet of a flow, and a flow that has used every packet number
  cover property (@(posedge clk) disable iff (!rst_n) rel_fire && rel_tracked && (rel_seq == 1));

  cover property (@(posedge clk) disable iff (!rst_n)
      rel_fire && rel_tracked && (int'(rel_seq) == CELLS));

  // Forward verdict dropped by a block, and a flow end that lifts one
  cover property (@(posedge clk) disable iff (!rst_n) rel_fire && rel_blocked);

  cover property (@(posedge clk) disable iff (!rst_n) rel_fire && rel_was_blocked && rel_end);

endmodule
