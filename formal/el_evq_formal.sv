// ============================================================================
// el_evq_formal.sv : proof harness for the el_evq ring
// ============================================================================

`include "el_defs.vh"

module el_evq_formal #(
    parameter int SIZE_LOG2  = 4,
    parameter int DATA_BITS  = 4,
    parameter bit DATA_CHECK = 1,
    parameter bit ERRORS     = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              4:0] src_valid,
    input logic [    DATA_BITS-1:0] src_data         [5],
    input logic                     axi_awready,
    input logic                     axi_wready,
    input logic                     axi_bvalid,
    input logic [              1:0] axi_bresp,
    input logic [EL_AXI_ADDR_W-1:0] cfg_ring_base,
    input logic [             19:0] cfg_ring_tail,
    input logic [             19:0] cfg_irq_threshold,
    input logic [             15:0] cfg_irq_holdoff,
    input logic                     tick,
    input logic [    EL_TIME_W-1:0] now
);

  localparam int COUNT_WIDTH = 4;

  logic [              4:0] src_ready;
  logic [ EL_EVENT_W*5-1:0] src_event;
  logic                     axi_awvalid;
  logic [ EL_AXI_TAG_W-1:0] axi_awtag;
  logic [EL_AXI_ADDR_W-1:0] axi_awaddr;
  logic [ EL_AXI_LEN_W-1:0] axi_awlen;
  logic                     axi_wvalid;
  logic [EL_AXI_DATA_W-1:0] axi_wdata;
  logic                     axi_wlast;
  logic                     axi_bready;
  logic [             19:0] ring_head;
  logic                     irq_set;
  logic [              1:0] cnt_inc;
  logic                     idle;
  logic [              4:0] size_log2;

  // Small records keep the data state small
  for (genvar i = 0; i < 5; i++) begin : g_event
    assign src_event[i*EL_EVENT_W+:EL_EVENT_W] = EL_EVENT_W'(src_data[i]);
  end

  assign size_log2 = 5'(SIZE_LOG2);

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  // Base held, tail zero in reset and never past the head
  logic [EL_AXI_ADDR_W-1:0] base_before;
  logic [             19:0] tail_before;
  logic [             19:0] head_before;
  logic                     run_before;
  logic [             19:0] size_mask;

  assign size_mask = ~(20'hfffff << SIZE_LOG2);

  always_ff @(posedge clk) begin
    base_before <= cfg_ring_base;
    tail_before <= cfg_ring_tail;
    head_before <= ring_head;
    run_before  <= rst_n && formal_started;
  end

  always_comb if (formal_started) assume (cfg_ring_base == base_before);
  always_comb if (!rst_n) assume (cfg_ring_tail == 20'd0);
  always_comb
    if (rst_n && run_before)
      assume ((cfg_ring_tail & ~size_mask) == 20'd0 &&
              ((cfg_ring_tail - tail_before) & size_mask) <=
              ((head_before - tail_before) & size_mask));
  always_comb if (rst_n && !run_before) assume (cfg_ring_tail == 20'd0);

  // Responses only for writes whose address and data were sent
  logic [COUNT_WIDTH-1:0] aw_open;
  logic [COUNT_WIDTH-1:0] w_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
    end else begin
      aw_open <= aw_open + COUNT_WIDTH'(axi_awvalid && axi_awready) - COUNT_WIDTH'(axi_bvalid);
      w_open  <= w_open + COUNT_WIDTH'(axi_wvalid && axi_wready) - COUNT_WIDTH'(axi_bvalid);
    end
  end

  always_comb if (axi_bvalid) assume ((aw_open != '0) && (w_open != '0));

  // Error responses only where the proof is bounded
  always_comb if (!ERRORS) assume (!axi_bresp[1]);

  // ==========================================================================
  // Design and checker
  // ==========================================================================
  el_evq u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .act_valid         (src_valid[0]),
      .act_ready         (src_ready[0]),
      .act_event         (src_event[0*EL_EVENT_W+:EL_EVENT_W]),
      .tcp_valid         (src_valid[1]),
      .tcp_ready         (src_ready[1]),
      .tcp_event         (src_event[1*EL_EVENT_W+:EL_EVENT_W]),
      .ftbl_valid        (src_valid[2]),
      .ftbl_ready        (src_ready[2]),
      .ftbl_event        (src_event[2*EL_EVENT_W+:EL_EVENT_W]),
      .rsm_valid         (src_valid[3]),
      .rsm_ready         (src_ready[3]),
      .rsm_event         (src_event[3*EL_EVENT_W+:EL_EVENT_W]),
      .csr_valid         (src_valid[4]),
      .csr_ready         (src_ready[4]),
      .csr_event         (src_event[4*EL_EVENT_W+:EL_EVENT_W]),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awtag         (axi_awtag),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_wlast         (axi_wlast),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_btag          ('0),
      .axi_bresp         (axi_bresp),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(size_log2),
      .cfg_ring_tail     (cfg_ring_tail),
      .cfg_irq_threshold (cfg_irq_threshold),
      .cfg_irq_holdoff   (cfg_irq_holdoff),
      .tick              (tick),
      .now               (now),
      .ring_head         (ring_head),
      .irq_set           (irq_set),
      .cnt_inc           (cnt_inc),
      .idle              (idle)
  );

  el_evq_ring_chk #(
      .EVENT_WIDTH(EL_EVENT_W),
      .ADDR_WIDTH (EL_AXI_ADDR_W),
      .TIME_LSB   (EL_EV_TIME_LSB),
      .TIME_WIDTH (EL_TIME_W),
      .DATA_CHECK (DATA_CHECK)
  ) u_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .src_valid         (src_valid),
      .src_ready         (src_ready),
      .src_event         (src_event),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awaddr        (axi_awaddr),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_berror        (axi_bresp[1]),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(size_log2),
      .cfg_ring_tail     (cfg_ring_tail),
      .now               (now),
      .ring_head         (ring_head),
      .cnt_inc           (cnt_inc)
  );

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  // The reference model of the checker and the design state agree, which
  // makes the ring properties inductive.
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.next_index == u_dut.evq_issue);
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.ok_head == u_dut.evq_head);
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.inflight == u_dut.evq_inflight);
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.discard == u_dut.evq_discard);
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.record_valid == u_dut.evq_rec_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_chk.record_valid || ((u_chk.record_aw == u_dut.evq_aw_done) &&
                              (u_chk.record_w == u_dut.evq_w_done)));
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_chk.record_valid ||
      (u_dut.evq_rec_addr == cfg_ring_base + {u_chk.record_index, 5'd0}));
  assert property (@(posedge clk) disable iff (!rst_n)
      !DATA_CHECK || !u_chk.record_valid || (u_dut.evq_rec_data == u_chk.record_data));

  // Ring positions relative to the tail
  logic [19:0] head_place;
  logic [19:0] issue_place;
  logic [19:0] record_place;

  assign head_place   = (u_chk.ok_head - cfg_ring_tail) & size_mask;
  assign issue_place  = (u_chk.next_index - cfg_ring_tail) & size_mask;
  assign record_place = (u_chk.record_index - cfg_ring_tail) & size_mask;

  assert property (@(posedge clk) disable iff (!rst_n)
      ((u_chk.next_index & ~size_mask) == 20'd0) && ((u_chk.ok_head & ~size_mask) == 20'd0) &&
      (!u_chk.record_valid || ((u_chk.record_index & ~size_mask) == 20'd0)));
  assert property (@(posedge clk) disable iff (!rst_n)
      ((u_chk.next_index - u_chk.ok_head) & size_mask) == 20'(u_chk.inflight - u_chk.discard));
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.discard <= u_chk.inflight);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_chk.inflight) == 32'(aw_open) + 32'(u_chk.record_valid && !u_chk.record_aw));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_chk.inflight) == 32'(w_open) + 32'(u_chk.record_valid && !u_chk.record_w));
  assert property (@(posedge clk) disable iff (!rst_n) ERRORS || (u_chk.discard == '0));
  assert property (@(posedge clk) disable iff (!rst_n) head_place <= issue_place);
  // A record still in the stage at a failed response is discarded later
  logic record_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_stale <= 1'b0;
    end else if (u_chk.b_rewind) begin
      record_stale <= u_chk.take_ok || (u_chk.record_valid && !u_chk.record_done);
    end else if (u_chk.take_ok || u_chk.record_done) begin
      record_stale <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !u_chk.record_valid || record_stale ||
      ((((u_chk.next_index - u_chk.record_index) & size_mask) == 20'd1) &&
       (u_chk.inflight > u_chk.discard)));
  assert property (@(posedge clk) disable iff (!rst_n)
      !record_stale || (u_chk.record_valid && (u_chk.next_index == u_chk.ok_head) &&
                        (u_chk.discard != '0) && (record_place > head_place)));
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_chk.record_valid || ((record_place >= head_place) && (record_place != size_mask)));

endmodule
