// ============================================================================
// el_rsm_free.v : free-block cache over the DRAM stack
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_free (
    input wire clk,
    input wire rst_n,

    input  wire [EL_AXI_ADDR_W-1:0] cfg_stack_base,
    input  wire [   EL_BLOCK_W-1:0] cfg_blocks,
    input  wire                     init_start,
    output reg                      init_done,
    output reg                      ready,

    // block allocation and return
    output wire                          alloc_valid,
    input  wire                          alloc_ready,
    output wire [EL_RSM_ENT_BLOCK_W-1:0] alloc_block,
    output wire                          pool_empty,
    input  wire                          put_valid,
    output wire                          put_ready,
    input  wire [EL_RSM_ENT_BLOCK_W-1:0] put_block,

    // stack writes
    output wire                     wq_valid,
    input  wire                     wq_ready,
    output wire [EL_AXI_ADDR_W-1:0] wq_addr,
    output wire [ EL_AXI_LEN_W-1:0] wq_len,
    output wire                     w_valid,
    input  wire                     w_ready,
    output reg  [EL_AXI_DATA_W-1:0] w_data,

    // stack reads
    output wire                     rq_valid,
    input  wire                     rq_ready,
    output wire [EL_AXI_ADDR_W-1:0] rq_addr,
    input  wire                     rd_valid,
    input  wire [ EL_AXI_TAG_W-1:0] rd_tag,
    input  wire [EL_AXI_DATA_W-1:0] rd_data,
    input  wire                     rd_error,

    // stack write responses
    input wire b_valid,
    input wire b_error,

    input  wire pend_empty,
    output wire idle
);

  localparam integer BEAT_INDEX_W = EL_BLOCK_W - 2;
  localparam integer LANE_W = EL_RSM_STACK_LANE_W;
  localparam integer STACK_ENTRY_W = EL_RSM_STACK_ENTRY_W;
  localparam [EL_RSM_CACHE_CNT_W-1:0] CACHE_FULL = EL_RSM_CACHE[EL_RSM_CACHE_CNT_W-1:0];
  localparam [EL_RSM_CACHE_CNT_W-1:0] REFILL_MARK = EL_RSM_REFILL_MARK[EL_RSM_CACHE_CNT_W-1:0];
  localparam [EL_RSM_CACHE_CNT_W-1:0] SPILL_MARK = EL_RSM_SPILL_MARK[EL_RSM_CACHE_CNT_W-1:0];
  localparam [BEAT_INDEX_W-1:0] BURST_BEATS = EL_RSM_BURST[BEAT_INDEX_W-1:0];
  localparam integer CUT_W = BEAT_INDEX_W + EL_RSM_INIT_BLOCKS_LOG2;

  reg [EL_RSM_FREE_STATE_W-1:0] free_state;
  reg [EL_RSM_ENT_BLOCK_W-1:0] cache_block[0:EL_RSM_CACHE-1];
  reg [EL_RSM_CACHE_CNT_W-1:0] cache_count;
  reg [EL_BLOCK_W-1:0] stack_top;
  reg [BEAT_INDEX_W-1:0] init_beat;
  reg [BEAT_INDEX_W-1:0] init_beats;
  reg [EL_AXI_LEN_W-1:0] burst_left;
  reg [LANE_W-1:0] lane;
  reg [LANE_W-1:0] refill_last_lane;
  reg [EL_AXI_DATA_W-1:0] stack_beat;
  reg [EL_BLOCK_W-1:0] refill_top;
  reg refill_failed;
  reg [1:0] spill_tries;
  reg [BEAT_INDEX_W-1:0] init_resp;
  reg init_failed;
  reg [CUT_W-1:0] init_cut;

  // ==========================================================================
  // Cache operations, one per cycle
  // ==========================================================================
  wire cache_empty = (cache_count == {EL_RSM_CACHE_CNT_W{1'b0}});
  wire cache_full = (cache_count == CACHE_FULL);
  wire [EL_RSM_CACHE_IDX_W-1:0] cache_top_index = cache_count[EL_RSM_CACHE_IDX_W-1:0] - 1'b1;
  wire [EL_RSM_CACHE_IDX_W-1:0] cache_push_index = cache_count[EL_RSM_CACHE_IDX_W-1:0];

  wire do_alloc = alloc_ready && !cache_empty;
  wire do_put = put_valid && !do_alloc && !cache_full;
  wire do_refill = (free_state == EL_RSM_FREE_REFILL_PUSH) && !do_alloc && !put_valid && !cache_full;
  // A spill gives way to a put, except when the cache is full: the put
  // cannot go in then, and waiting for it would never end
  wire do_spill = (free_state == EL_RSM_FREE_SPILL_POP) && !do_alloc &&
      (!put_valid || cache_full) && !cache_empty;
  wire cache_push = do_put || do_refill;
  wire cache_pop = do_alloc || do_spill;

  wire [EL_RSM_ENT_BLOCK_W-1:0] refill_block = stack_beat[lane*STACK_ENTRY_W+:EL_RSM_ENT_BLOCK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_count <= {EL_RSM_CACHE_CNT_W{1'b0}};
    end else if (cache_push && !cache_pop) begin
      cache_count <= cache_count + 1'b1;
    end else if (cache_pop && !cache_push) begin
      cache_count <= cache_count - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cache_push) begin
      cache_block[cache_push_index] <= do_put ? put_block : refill_block;
    end
  end

  assign alloc_valid = !cache_empty;
  assign alloc_block = cache_block[cache_top_index];
  assign put_ready = !do_alloc && !cache_full;
  // After a failed refill the stack beat is tried again, and the pool counts
  // as empty meanwhile so that an allocation is refused instead of waiting.
  assign pool_empty = cache_empty &&
      (((stack_top == {EL_BLOCK_W{1'b0}}) && (free_state == EL_RSM_FREE_IDLE)) || refill_failed);

  // ==========================================================================
  // Stack transfers
  // ==========================================================================
  wire [EL_BLOCK_W-1:0] top_last = stack_top - 1'b1;
  wire [BEAT_INDEX_W-1:0] init_left = init_beats - init_beat;
  wire [EL_AXI_LEN_W-1:0] init_burst = (init_left > BURST_BEATS) ?
      EL_RSM_BURST[EL_AXI_LEN_W-1:0] : init_left[EL_AXI_LEN_W-1:0];
  wire refill_due = (cache_count < REFILL_MARK) && (stack_top != {EL_BLOCK_W{1'b0}});
  wire spill_due = (cache_count > SPILL_MARK) && (stack_top[LANE_W-1:0] == {LANE_W{1'b0}});
  wire w_fire = w_valid && w_ready;
  wire refill_beat = (free_state == EL_RSM_FREE_REFILL_WAIT) && rd_valid && (rd_tag == EL_RSM_TAG_STACK);
  wire [CUT_W-1:0] blocks_wide = {{(CUT_W - EL_BLOCK_W) {1'b0}}, cfg_blocks};
  // Initialization stops the stack below the first burst whose write failed
  wire [EL_BLOCK_W-1:0] init_top = (init_failed && (init_cut < blocks_wide)) ?
      init_cut[EL_BLOCK_W-1:0] : cfg_blocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_state       <= EL_RSM_FREE_OFF;
      init_done        <= 1'b0;
      ready            <= 1'b0;
      stack_top        <= {EL_BLOCK_W{1'b0}};
      init_beat        <= {BEAT_INDEX_W{1'b0}};
      init_beats       <= {BEAT_INDEX_W{1'b0}};
      burst_left       <= {EL_AXI_LEN_W{1'b0}};
      lane             <= {LANE_W{1'b0}};
      refill_last_lane <= {LANE_W{1'b0}};
      refill_top       <= {EL_BLOCK_W{1'b0}};
      refill_failed    <= 1'b0;
      spill_tries      <= 2'd0;
      init_resp        <= {BEAT_INDEX_W{1'b0}};
      init_failed      <= 1'b0;
      init_cut         <= {CUT_W{1'b0}};
    end else begin
      init_done <= 1'b0;
      if ((free_state == EL_RSM_FREE_INIT_REQ) || (free_state == EL_RSM_FREE_INIT_DATA) ||
          (free_state == EL_RSM_FREE_INIT_DRAIN)) begin
        if (b_valid) begin
          init_resp <= init_resp + 1'b1;
        end
        if (b_error && !init_failed) begin
          init_failed <= 1'b1;
          init_cut    <= {init_resp, {EL_RSM_INIT_BLOCKS_LOG2{1'b0}}};
        end
      end
      case (free_state)
        EL_RSM_FREE_OFF: begin
          if (init_start) begin
            free_state <= EL_RSM_FREE_INIT_REQ;
            init_resp <= {BEAT_INDEX_W{1'b0}};
            init_failed <= 1'b0;
            init_beat <= {BEAT_INDEX_W{1'b0}};
            init_beats <= cfg_blocks[EL_BLOCK_W-1:LANE_W] +
                {{(BEAT_INDEX_W - 1) {1'b0}}, (cfg_blocks[LANE_W-1:0] != {LANE_W{1'b0}})};
          end
        end
        EL_RSM_FREE_INIT_REQ: begin
          if (init_beat == init_beats) begin
            free_state <= EL_RSM_FREE_INIT_DRAIN;
          end else if (wq_ready) begin
            free_state <= EL_RSM_FREE_INIT_DATA;
            burst_left <= init_burst - 1'b1;
          end
        end
        EL_RSM_FREE_INIT_DATA: begin
          if (w_fire) begin
            init_beat  <= init_beat + 1'b1;
            burst_left <= burst_left - 1'b1;
            if (burst_left == {EL_AXI_LEN_W{1'b0}}) begin
              free_state <= EL_RSM_FREE_INIT_REQ;
            end
          end
        end
        EL_RSM_FREE_INIT_DRAIN: begin
          if (pend_empty) begin
            free_state <= EL_RSM_FREE_IDLE;
            init_done  <= 1'b1;
            ready      <= 1'b1;
            stack_top  <= init_top;
          end
        end
        EL_RSM_FREE_IDLE: begin
          if (refill_due) begin
            free_state <= EL_RSM_FREE_REFILL_REQ;
            refill_top <= stack_top;
            refill_last_lane <= top_last[LANE_W-1:0];
          end else if (spill_due) begin
            free_state <= EL_RSM_FREE_SPILL_POP;
            lane <= {LANE_W{1'b0}};
          end
        end
        EL_RSM_FREE_REFILL_REQ: begin
          if (rq_ready) begin
            free_state <= EL_RSM_FREE_REFILL_WAIT;
            stack_top  <= {top_last[EL_BLOCK_W-1:LANE_W], {LANE_W{1'b0}}};
          end
        end
        EL_RSM_FREE_REFILL_WAIT: begin
          // A failed beat leaves its entries on the stack
          if (refill_beat && rd_error) begin
            free_state    <= EL_RSM_FREE_IDLE;
            stack_top     <= refill_top;
            refill_failed <= 1'b1;
          end else if (refill_beat) begin
            free_state    <= EL_RSM_FREE_REFILL_PUSH;
            refill_failed <= 1'b0;
            lane          <= {LANE_W{1'b0}};
          end
        end
        EL_RSM_FREE_REFILL_PUSH: begin
          if (do_refill) begin
            lane <= lane + 1'b1;
            if (lane == refill_last_lane) begin
              free_state <= EL_RSM_FREE_IDLE;
            end
          end
        end
        EL_RSM_FREE_SPILL_POP: begin
          if (do_spill) begin
            lane <= lane + 1'b1;
            if (lane == {LANE_W{1'b1}}) begin
              free_state <= EL_RSM_FREE_SPILL_REQ;
            end
          end
        end
        EL_RSM_FREE_SPILL_REQ: begin
          if (wq_ready) begin
            free_state <= EL_RSM_FREE_SPILL_DATA;
          end
        end
        EL_RSM_FREE_SPILL_DATA: begin
          if (w_fire) begin
            free_state <= EL_RSM_FREE_SPILL_RESP;
          end
        end
        default: begin
          // The top moves only once the beat is written. A beat that fails
          // four times is given up and its eight blocks leave the pool,
          // because a stack entry that may be stale must never be refilled.
          if (b_valid && b_error && (spill_tries != EL_RSM_RETRIES)) begin
            free_state  <= EL_RSM_FREE_SPILL_REQ;
            spill_tries <= spill_tries + 1'b1;
          end else if (b_valid) begin
            free_state  <= EL_RSM_FREE_IDLE;
            spill_tries <= 2'd0;
            if (!b_error) begin
              stack_top <= stack_top + EL_RSM_STACK_LANES[EL_BLOCK_W-1:0];
            end
          end
        end
      endcase
    end
  end

  // Refill and spill beat
  always @(posedge clk) begin
    if (refill_beat && !rd_error) begin
      stack_beat <= rd_data;
    end else if (do_spill) begin
      stack_beat[lane*STACK_ENTRY_W+:STACK_ENTRY_W] <= {
        {(STACK_ENTRY_W - EL_RSM_ENT_BLOCK_W) {1'b0}}, cache_block[cache_top_index]
      };
    end
  end

  // ==========================================================================
  // DRAM requests
  // ==========================================================================
  // Stack base registered at the port. The registers hold it still while the
  // unit is enabled, and enabling takes a later register write.
  reg [EL_AXI_ADDR_W-1:0] stack_base;
  always @(posedge clk) begin
    stack_base <= cfg_stack_base;
  end

  // Initialization address registered. init_beat holds still through
  // INIT_REQ, so a request waits there one cycle for the sum to follow it.
  reg [EL_AXI_ADDR_W-1:0] init_addr;
  reg init_settled;
  always @(posedge clk) begin
    init_addr <= stack_base + {{(EL_AXI_ADDR_W - BEAT_INDEX_W - 5) {1'b0}}, init_beat, 5'd0};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_settled <= 1'b0;
    end else begin
      init_settled <= (free_state == EL_RSM_FREE_INIT_REQ);
    end
  end

  wire [EL_AXI_ADDR_W-1:0] spill_addr = stack_base +
      {{(EL_AXI_ADDR_W - EL_BLOCK_W - 2) {1'b0}}, stack_top, 2'd0};

  // Refill address registered. stack_top holds still in the idle cycle before
  // a refill request and through it, so the registered sum is always current.
  reg [EL_AXI_ADDR_W-1:0] refill_addr;
  always @(posedge clk) begin
    refill_addr <= stack_base +
        {{(EL_AXI_ADDR_W - EL_BLOCK_W - 2) {1'b0}}, top_last[EL_BLOCK_W-1:LANE_W], 5'd0};
  end

  wire init_req = (free_state == EL_RSM_FREE_INIT_REQ) && init_settled && (init_beat != init_beats);
  assign wq_valid = init_req || (free_state == EL_RSM_FREE_SPILL_REQ);
  assign wq_addr  = init_req ? init_addr : spill_addr;
  assign wq_len   = init_req ? (init_burst - 1'b1) : {EL_AXI_LEN_W{1'b0}};
  assign w_valid  = (free_state == EL_RSM_FREE_INIT_DATA) || (free_state == EL_RSM_FREE_SPILL_DATA);

  integer lane_index;
  always @* begin
    if (free_state == EL_RSM_FREE_INIT_DATA) begin
      for (lane_index = 0; lane_index < EL_RSM_STACK_LANES; lane_index = lane_index + 1) begin
        w_data[lane_index*STACK_ENTRY_W+:STACK_ENTRY_W] = {
          {(STACK_ENTRY_W - BEAT_INDEX_W - LANE_W) {1'b0}}, init_beat, lane_index[LANE_W-1:0]
        };
      end
    end else begin
      w_data = stack_beat;
    end
  end

  assign rq_valid = (free_state == EL_RSM_FREE_REFILL_REQ);
  assign rq_addr = refill_addr;

  assign idle = ((free_state == EL_RSM_FREE_IDLE) && !refill_due && !spill_due) || (free_state == EL_RSM_FREE_OFF);

endmodule
