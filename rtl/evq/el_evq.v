// ============================================================================
// el_evq.v : event ring writer and interrupt moderation
// ============================================================================

`include "el_defs.vh"

module el_evq (
    input wire clk,
    input wire rst_n,

    // event sources
    input  wire                  act_valid,
    output wire                  act_ready,
    input  wire [EL_EVENT_W-1:0] act_event,
    input  wire                  tcp_valid,
    output wire                  tcp_ready,
    input  wire [EL_EVENT_W-1:0] tcp_event,
    input  wire                  ftbl_valid,
    output wire                  ftbl_ready,
    input  wire [EL_EVENT_W-1:0] ftbl_event,
    input  wire                  rsm_valid,
    output wire                  rsm_ready,
    input  wire [EL_EVENT_W-1:0] rsm_event,
    input  wire                  csr_valid,
    output wire                  csr_ready,
    input  wire [EL_EVENT_W-1:0] csr_event,

    // DRAM writes
    output wire                     axi_awvalid,
    input  wire                     axi_awready,
    output wire [ EL_AXI_TAG_W-1:0] axi_awtag,
    output wire [EL_AXI_ADDR_W-1:0] axi_awaddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_awlen,
    output wire                     axi_wvalid,
    input  wire                     axi_wready,
    output wire [EL_AXI_DATA_W-1:0] axi_wdata,
    output wire                     axi_wlast,
    input  wire                     axi_bvalid,
    output wire                     axi_bready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_btag,
    input  wire [              1:0] axi_bresp,

    // configuration
    input wire [EL_AXI_ADDR_W-1:0] cfg_ring_base,
    input wire [              4:0] cfg_ring_size_log2,
    input wire [             19:0] cfg_ring_tail,
    input wire [             19:0] cfg_irq_threshold,
    input wire [             15:0] cfg_irq_holdoff,
    input wire                     tick,
    input wire [    EL_TIME_W-1:0] now,

    output wire [19:0] ring_head,
    output wire        irq_set,
    output wire [ 1:0] cnt_inc,
    output wire        idle
);

  // ==========================================================================
  // Source arbitration
  // ==========================================================================
  wire [EL_EVQ_SOURCES-1:0] evq_req;
  wire [EL_EVQ_SOURCES-1:0] evq_grant;
  wire                      evq_take;
  reg  [    EL_EVENT_W-1:0] evq_pick;

  assign evq_req = {csr_valid, rsm_valid, ftbl_valid, tcp_valid, act_valid};

  el_rr_arb #(
      .N(EL_EVQ_SOURCES)
  ) u_source_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (evq_req),
      .grant (evq_grant),
      .accept(evq_take)
  );

  always @(*) begin
    case (1'b1)
      evq_grant[0]: evq_pick = act_event;
      evq_grant[1]: evq_pick = tcp_event;
      evq_grant[2]: evq_pick = ftbl_event;
      evq_grant[3]: evq_pick = rsm_event;
      default:      evq_pick = csr_event;
    endcase
  end

  assign act_ready  = evq_grant[0] && evq_take;
  assign tcp_ready  = evq_grant[1] && evq_take;
  assign ftbl_ready = evq_grant[2] && evq_take;
  assign rsm_ready  = evq_grant[3] && evq_take;
  assign csr_ready  = evq_grant[4] && evq_take;

  // ==========================================================================
  // Ring pointers
  // ==========================================================================
  reg  [      EL_EVQ_INDEX_W-1:0] evq_head;
  reg  [      EL_EVQ_INDEX_W-1:0] evq_issue;
  reg  [EL_EVQ_OUTSTANDING_W-1:0] evq_inflight;
  reg  [EL_EVQ_OUTSTANDING_W-1:0] evq_discard;
  reg                             evq_rewind;
  wire [      EL_EVQ_INDEX_W-1:0] evq_size_mask;
  wire [                     4:0] evq_size_log2;
  wire [      EL_EVQ_INDEX_W-1:0] evq_issue_next;
  wire                            evq_full;
  wire [      EL_EVQ_INDEX_W-1:0] evq_pending;

  assign evq_size_log2  = (cfg_ring_size_log2 < EL_EVQ_RING_LOG2_MIN[4:0]) ?
                          EL_EVQ_RING_LOG2_MIN[4:0] :
                          (cfg_ring_size_log2 > EL_EVQ_RING_LOG2_MAX[4:0]) ?
                          EL_EVQ_RING_LOG2_MAX[4:0] : cfg_ring_size_log2;
  assign evq_size_mask = ~({EL_EVQ_INDEX_W{1'b1}} << evq_size_log2);
  assign evq_issue_next = (evq_issue + 1'b1) & evq_size_mask;
  assign evq_full = (evq_issue_next == (cfg_ring_tail & evq_size_mask));
  assign evq_pending = (evq_head - cfg_ring_tail) & evq_size_mask;

  // ==========================================================================
  // Record stage
  // ==========================================================================
  // A record waits here until both its address and data beats are taken.
  reg evq_rec_valid;
  reg [EL_EVENT_W-1:0] evq_rec_data;
  reg [EL_AXI_ADDR_W-1:0] evq_rec_addr;
  reg evq_aw_done;
  reg evq_w_done;
  reg evq_lost;
  reg evq_dropped;

  wire evq_aw_fire = axi_awvalid && axi_awready;
  wire evq_w_fire = axi_wvalid && axi_wready;
  wire evq_rec_done = evq_rec_valid && (evq_aw_done || evq_aw_fire) && (evq_w_done || evq_w_fire);
  wire evq_room = (evq_inflight < EL_EVQ_OUTSTANDING[EL_EVQ_OUTSTANDING_W-1:0]) || axi_bvalid;
  wire evq_stage_free = !evq_rec_valid || evq_rec_done;

  assign evq_take = (|evq_req) && (evq_full || (evq_stage_free && evq_room));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_rec_valid <= 1'b0;
      evq_aw_done   <= 1'b0;
      evq_w_done    <= 1'b0;
      evq_issue     <= {EL_EVQ_INDEX_W{1'b0}};
      evq_lost      <= 1'b0;
    end else begin
      evq_lost <= evq_take && evq_full;
      if (evq_rewind) evq_issue <= evq_head;
      else if (evq_take && !evq_full) evq_issue <= evq_issue_next;
      if (evq_take && !evq_full) begin
        evq_rec_valid <= 1'b1;
        evq_aw_done   <= 1'b0;
        evq_w_done    <= 1'b0;
      end else if (evq_rec_done) begin
        evq_rec_valid <= 1'b0;
      end else begin
        if (evq_aw_fire) evq_aw_done <= 1'b1;
        if (evq_w_fire) evq_w_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (evq_take && !evq_full) begin
      evq_rec_data <= evq_pick;
      evq_rec_data[EL_EV_TIME_LSB+:EL_TIME_W] <= now;
      evq_rec_addr <= cfg_ring_base +
          {{(EL_AXI_ADDR_W - EL_EVQ_INDEX_W - 5) {1'b0}}, evq_issue, 5'd0};
    end
  end

  assign axi_awvalid = evq_rec_valid && !evq_aw_done;
  assign axi_awtag   = {EL_AXI_TAG_W{1'b0}};
  assign axi_awaddr  = evq_rec_addr;
  assign axi_awlen   = {EL_AXI_LEN_W{1'b0}};
  assign axi_wvalid  = evq_rec_valid && !evq_w_done;
  assign axi_wdata   = evq_rec_data;
  assign axi_wlast   = 1'b1;

  // ==========================================================================
  // Write responses
  // ==========================================================================
  // Responses of one tag return in order, so the head follows them. A record
  // whose write fails is lost, and so is every record taken before its
  // response: their responses are discarded, the head stays on the failed
  // record and the next record is written there. The arbiter reports the
  // error itself.
  wire evq_b_fire = axi_bvalid && axi_bready;
  wire evq_b_error = evq_b_fire && axi_bresp[1];
  wire evq_b_drop = evq_b_fire && (evq_discard != {EL_EVQ_OUTSTANDING_W{1'b0}});
  wire evq_advance = evq_b_fire && !evq_b_drop && !evq_b_error;
  wire [EL_EVQ_OUTSTANDING_W-1:0] evq_inflight_next;

  assign axi_bready = 1'b1;
  assign evq_inflight_next = evq_inflight +
      {{(EL_EVQ_OUTSTANDING_W - 1) {1'b0}}, evq_take && !evq_full} -
      {{(EL_EVQ_OUTSTANDING_W - 1) {1'b0}}, evq_b_fire};

  always @(*) begin
    evq_rewind = evq_b_error && !evq_b_drop;
  end

  // tag and the low response bit are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire evq_unused_b = ^{axi_btag, axi_bresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_head     <= {EL_EVQ_INDEX_W{1'b0}};
      evq_inflight <= {EL_EVQ_OUTSTANDING_W{1'b0}};
      evq_discard  <= {EL_EVQ_OUTSTANDING_W{1'b0}};
      evq_dropped  <= 1'b0;
    end else begin
      if (evq_advance) evq_head <= (evq_head + 1'b1) & evq_size_mask;
      evq_inflight <= evq_inflight_next;
      evq_dropped  <= evq_b_drop || evq_rewind;
      if (evq_rewind) evq_discard <= evq_inflight_next;
      else if (evq_b_drop) evq_discard <= evq_discard - 1'b1;
    end
  end

  // ==========================================================================
  // Interrupt moderation
  // ==========================================================================
  reg         evq_hold_run;
  reg  [15:0] evq_hold_count;
  reg         evq_hold_fire;
  wire        evq_over = (cfg_irq_threshold != 20'd0) && (evq_pending >= cfg_irq_threshold);
  wire        evq_empty = (evq_pending == {EL_EVQ_INDEX_W{1'b0}});

  // The holdoff runs whenever records wait below the threshold, whatever
  // left them there: a write before CTRL.ENABLE, the first record into an
  // empty ring, or a RING_TAIL write that leaves some unread. The count is
  // loaded again at the expiring tick itself and keeps running, so the tick
  // of the next cycle already counts and the period is IRQ_HOLDOFF ticks even
  // when every cycle is a tick.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_hold_run   <= 1'b0;
      evq_hold_count <= 16'd0;
      evq_hold_fire  <= 1'b0;
    end else begin
      evq_hold_fire <= 1'b0;
      if (evq_empty || evq_over) begin
        evq_hold_run <= 1'b0;
      end else if (!evq_hold_run) begin
        evq_hold_run   <= 1'b1;
        evq_hold_count <= cfg_irq_holdoff;
      end else if (tick) begin
        if (evq_hold_count <= 16'd1) begin
          evq_hold_fire  <= 1'b1;
          evq_hold_count <= cfg_irq_holdoff;
        end else begin
          evq_hold_count <= evq_hold_count - 1'b1;
        end
      end
    end
  end

  assign irq_set = evq_over || evq_hold_fire;
  assign ring_head = evq_head;
  assign cnt_inc = {1'b0, evq_lost} + {1'b0, evq_dropped};
  assign idle = !evq_rec_valid && (evq_inflight == {EL_EVQ_OUTSTANDING_W{1'b0}}) && !(|evq_req);

endmodule
