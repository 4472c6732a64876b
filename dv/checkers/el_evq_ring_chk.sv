// ============================================================================
// el_evq_ring_chk.sv : event ring records, indices and head checker
// ============================================================================

module el_evq_ring_chk #(
    parameter int EVENT_WIDTH = 256,
    parameter int ADDR_WIDTH  = 40,
    parameter int TIME_LSB    = 96,
    parameter int TIME_WIDTH  = 32,
    parameter int SOURCES     = 5,
    parameter int OUTSTANDING = 4,
    parameter bit DATA_CHECK  = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [            SOURCES-1:0] src_valid,
    input logic [            SOURCES-1:0] src_ready,
    input logic [SOURCES*EVENT_WIDTH-1:0] src_event,
    input logic                           axi_awvalid,
    input logic                           axi_awready,
    input logic [         ADDR_WIDTH-1:0] axi_awaddr,
    input logic                           axi_wvalid,
    input logic                           axi_wready,
    input logic [        EVENT_WIDTH-1:0] axi_wdata,
    input logic                           axi_bvalid,
    input logic                           axi_bready,
    input logic                           axi_berror,
    input logic [         ADDR_WIDTH-1:0] cfg_ring_base,
    input logic [                    4:0] cfg_ring_size_log2,
    input logic [                   19:0] cfg_ring_tail,
    input logic [         TIME_WIDTH-1:0] now,
    input logic [                   19:0] ring_head,
    input logic [                    1:0] cnt_inc
);

  // ==========================================================================
  // Ring geometry from the configuration
  // ==========================================================================
  localparam int INDEX_WIDTH = 20;
  localparam int COUNT_WIDTH = $clog2(OUTSTANDING + 2);

  logic [            4:0] size_log2;
  logic [INDEX_WIDTH-1:0] size_mask;
  logic [INDEX_WIDTH-1:0] tail;

  assign size_log2 = (cfg_ring_size_log2 < 5'd4) ? 5'd4 :
                     (cfg_ring_size_log2 > 5'd20) ? 5'd20 : cfg_ring_size_log2;
  assign size_mask = ~({INDEX_WIDTH{1'b1}} << size_log2);
  assign tail = cfg_ring_tail & size_mask;

  // ==========================================================================
  // Taken records
  // ==========================================================================
  logic                   take;
  logic [EVENT_WIDTH-1:0] take_event;
  logic                   ring_full;

  always_comb begin
    take_event = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (src_ready[i]) take_event = src_event[i*EVENT_WIDTH+:EVENT_WIDTH];
    end
    take_event[TIME_LSB+:TIME_WIDTH] = now;
  end

  assign take = (src_ready != '0);

  // Records taken and not answered, and answers to discard after an error
  logic [INDEX_WIDTH-1:0] next_index;
  logic [INDEX_WIDTH-1:0] ok_head;
  logic [COUNT_WIDTH-1:0] inflight;
  logic [COUNT_WIDTH-1:0] inflight_next;
  logic [COUNT_WIDTH-1:0] discard;
  logic                   record_valid;
  logic                   record_aw;
  logic                   record_w;
  logic [INDEX_WIDTH-1:0] record_index;
  logic [EVENT_WIDTH-1:0] record_data;
  logic [            1:0] expect_inc;
  logic                   take_ok;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;
  logic                   b_discard;
  logic                   b_rewind;
  logic [INDEX_WIDTH-1:0] aw_index;
  logic                   record_done;

  assign ring_full     = (((next_index + 1'b1) & size_mask) == tail);
  assign take_ok       = take && !ring_full;
  assign aw_fire       = axi_awvalid && axi_awready;
  assign w_fire        = axi_wvalid && axi_wready;
  assign b_fire        = axi_bvalid && axi_bready;
  assign b_discard     = b_fire && (discard != '0);
  assign b_rewind      = b_fire && (discard == '0) && axi_berror;
  assign inflight_next = inflight + COUNT_WIDTH'(take_ok) - COUNT_WIDTH'(b_fire);
  assign aw_index      = INDEX_WIDTH'((axi_awaddr - cfg_ring_base) >> 5) & size_mask;
  assign record_done   = record_valid && (record_aw || aw_fire) && (record_w || w_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index   <= '0;
      ok_head      <= '0;
      inflight     <= '0;
      discard      <= '0;
      record_valid <= 1'b0;
      record_aw    <= 1'b0;
      record_w     <= 1'b0;
      expect_inc   <= '0;
    end else begin
      inflight   <= inflight_next;
      expect_inc <= 2'(take && ring_full) + 2'(b_discard || b_rewind);

      // The failed record is written again at the head
      if (b_rewind) begin
        next_index <= ok_head;
        discard    <= inflight_next;
      end else begin
        if (take_ok) next_index <= (next_index + 1'b1) & size_mask;
        if (b_discard) discard <= discard - 1'b1;
      end
      if (b_fire && !b_discard && !b_rewind) ok_head <= (ok_head + 1'b1) & size_mask;

      if (take_ok) begin
        record_valid <= 1'b1;
        record_aw    <= 1'b0;
        record_w     <= 1'b0;
      end else if (record_done) begin
        record_valid <= 1'b0;
      end else begin
        if (aw_fire) record_aw <= 1'b1;
        if (w_fire) record_w <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_ok) begin
      record_index <= next_index;
      record_data  <= take_event;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One source taken per cycle, only a valid one
  assert property (@(posedge clk) disable iff (!rst_n)
      ((src_ready & (src_ready - 1'b1)) == '0) && ((src_ready & ~src_valid) == '0))
  else $error("el_evq_ring_chk: source taken twice or without valid in %m");

  // A record is written once, address and data, before the next is taken
  assert property (@(posedge clk) disable iff (!rst_n) !take_ok || !record_valid || record_done)
  else $error("el_evq_ring_chk: record taken before the previous one was written in %m");

  assert property (@(posedge clk) disable iff (!rst_n) !aw_fire || (record_valid && !record_aw))
  else $error("el_evq_ring_chk: write address without a record or twice in %m");

  assert property (@(posedge clk) disable iff (!rst_n) !w_fire || (record_valid && !record_w))
  else $error("el_evq_ring_chk: write data without a record or twice in %m");

  // Record contents with the time stamp
  assert property (@(posedge clk) disable iff (!rst_n)
      !DATA_CHECK || !w_fire || (axi_wdata == record_data))
  else $error("el_evq_ring_chk: record written differs from the one taken in %m");

  // Consecutive indices, rewound to the head after a failed write
  assert property (@(posedge clk) disable iff (!rst_n) !aw_fire || (aw_index == record_index))
  else
    $error(
        "el_evq_ring_chk: record written at index %0d, expected %0d in %m", aw_index, record_index
    );

  // Head counts the records written without error
  assert property (@(posedge clk) disable iff (!rst_n) ring_head == ok_head)
  else $error("el_evq_ring_chk: RING_HEAD %0d, expected %0d in %m", ring_head, ok_head);

  // No unread record overwritten, one slot kept free
  assert property (@(posedge clk) disable iff (!rst_n)
      !aw_fire || ((((aw_index - tail) & size_mask) >= ((ring_head - tail) & size_mask)) &&
                   (((aw_index - tail) & size_mask) != size_mask)))
  else $error("el_evq_ring_chk: write at index %0d over an unread record in %m", aw_index);

  // At most four records unanswered
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight) <= OUTSTANDING)
  else $error("el_evq_ring_chk: more than %0d writes outstanding in %m", OUTSTANDING);

  // Dropped, lost and discarded records counted
  assert property (@(posedge clk) disable iff (!rst_n) cnt_inc == expect_inc)
  else
    $error("el_evq_ring_chk: EVENTS_LOST increment %0d, expected %0d in %m", cnt_inc, expect_inc);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  cover property (@(posedge clk) disable iff (!rst_n) take && ring_full);

  cover property (@(posedge clk) disable iff (!rst_n) b_rewind);

  cover property (@(posedge clk) disable iff (!rst_n) b_discard);

  cover property (@(posedge clk) disable iff (!rst_n) int'(inflight) == OUTSTANDING);

endmodule
