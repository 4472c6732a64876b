// ============================================================================
// el_fcache_hold.v : hold timers of flows evicted with held segments
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_hold #(
    parameter integer HOLDS        = EL_FC_HOLDS,
    parameter integer HOLD_W       = EL_FC_HOLD_W,
    parameter integer HOLD_COUNT_W = EL_FC_HOLD_COUNT_W,
    parameter integer VICTIMS      = EL_FC_VICTIMS,
    parameter integer VICTIM_W     = EL_FC_VICTIM_W,
    parameter integer WAYS         = EL_FC_WAYS,
    parameter integer WAY_W        = EL_FC_WAY_W,
    parameter integer SET_W        = EL_CACHE_SET_W,
    parameter integer FP_W         = EL_FP_W,
    parameter integer KEY_W        = EL_KEY_W,
    parameter integer BUCKET_W     = EL_BUCKET_W,
    parameter integer FLOW_W       = SET_W + WAY_W,
    // derived, never set by an instance
    parameter integer BANK_ADDR_W  = FLOW_W - EL_FC_BANK_W,
    parameter integer WORD_W       = KEY_W + 2 * BUCKET_W + FP_W
) (
    input wire clk,
    input wire rst_n,

    input wire [EL_TIME_W-1:0] cfg_hold_timeout,
    input wire [EL_TIME_W-1:0] now,
    input wire                 quiesce,

    // way bits: read in L1, seen in L2, set by an install in L3
    input  wire              read_valid,
    input  wire [ SET_W-1:0] read_set,
    output wire [  WAYS-1:0] read_holds,
    input  wire              install_valid,
    input  wire [FLOW_W-1:0] install_flow,

    // bank writes of the context store
    input wire [            EL_FC_BANKS-1:0] bank_we,
    input wire [EL_FC_BANKS*BANK_ADDR_W-1:0] bank_addr,
    input wire [            EL_FC_BANKS-1:0] bank_bit,

    // evictions in L3, with the flow word of the victim entry
    input  wire                evict_valid,
    output reg                 hold_room,
    output wire                retry,
    input  wire                stage_valid,
    input  wire [VICTIM_W-1:0] stage_victim,
    input  wire [  WORD_W-1:0] stage_word,

    // evicted context and its timer from the resident sweep
    input wire                off_valid,
    input wire [VICTIM_W-1:0] off_victim,
    input wire                off_hold,
    input wire [EL_FCE_W-1:0] off_word,

    // HOLD_TMO lookups
    output reg                 lookup_valid,
    input  wire                lookup_ready,
    output wire [   KEY_W-1:0] lookup_key,
    output wire [BUCKET_W-1:0] lookup_bucket1,
    output wire [BUCKET_W-1:0] lookup_bucket2,
    output wire [    FP_W-1:0] lookup_fp,
    output wire                lookup_dir,
    output wire [EL_AUX_W-1:0] lookup_aux,

    output wire idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer FLOWS = 1 << FLOW_W;
  localparam integer HOLDS_LAST = HOLDS - 1;
  localparam [HOLD_COUNT_W-1:0] ROOM_LIMIT = HOLDS_LAST[HOLD_COUNT_W-1:0];
  localparam [HOLD_W-1:0] INDEX_LAST = HOLDS_LAST[HOLD_W-1:0];

  // ==========================================================================
  // Ways that hold segments
  // ==========================================================================
  // Every bank write gives the exact bit of its word. An install sets the bit
  // until its own bank write, so a way is never taken for free of segments
  // before its context has landed. An el_tcp write lands before its unpin
  // is issued, so an unpinned way's bit is exact.
  reg [FLOWS-1:0] way_holds;

  genvar flow_index;
  generate
    for (flow_index = 0; flow_index < FLOWS; flow_index = flow_index + 1) begin : g_way
      localparam [FLOW_W-1:0] FLOW = flow_index;
      localparam integer BANK = (flow_index >> WAY_W) % EL_FC_BANKS;
      localparam integer ADDR_VALUE = ((flow_index >> (WAY_W + EL_FC_BANK_W)) << WAY_W) |
          (flow_index % WAYS);
      localparam [BANK_ADDR_W-1:0] ADDR = ADDR_VALUE[BANK_ADDR_W-1:0];
      wire bank_hit = bank_we[BANK] && (bank_addr[BANK*BANK_ADDR_W+:BANK_ADDR_W] == ADDR);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          way_holds[flow_index] <= 1'b0;
        end else if (install_valid && (install_flow == FLOW)) begin
          way_holds[flow_index] <= 1'b1;
        end else if (bank_hit) begin
          way_holds[flow_index] <= bank_bit[BANK];
        end
      end
    end
  endgenerate

  // A way installed in the cycle of the read is seen here. One installed
  // while the read is in L2 is attached to its miss entry, so it is no
  // candidate then.
  reg [WAYS-1:0] holds_l2;
  integer read_way;
  always @(posedge clk) begin
    for (read_way = 0; read_way < WAYS; read_way = read_way + 1) begin
      holds_l2[read_way] <= way_holds[{read_set, read_way[WAY_W-1:0]}] ||
          (read_valid && install_valid && (install_flow == {read_set, read_way[WAY_W-1:0]}));
    end
  end
  assign read_holds = holds_l2;

  // ==========================================================================
  // Free list and init walk
  // ==========================================================================
  reg  [HOLD_W:0] init_count;
  wire            init_busy = !init_count[HOLD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {(HOLD_W + 1) {1'b0}};
    end else if (init_busy) begin
      init_count <= init_count + 1'b1;
    end
  end

  wire              free_push;
  wire [HOLD_W-1:0] free_index;
  wire              free_valid;
  wire              free_pop;
  wire [HOLD_W-1:0] free_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              free_in_ready;
  wire [  HOLD_W:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo_sram #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLDS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (init_busy || free_push),
      .in_ready (free_in_ready),
      .in_data  (init_busy ? init_count[HOLD_W-1:0] : free_index),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      .count    (free_count)
  );

  // ==========================================================================
  // Flow words of the victim entries
  // ==========================================================================
  wire [WORD_W-1:0] stage_rdata;

  el_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(VICTIMS)
  ) u_stage (
      .clk  (clk),
      .re   (off_valid),
      .raddr(off_victim),
      .rdata(stage_rdata),
      .we   (stage_valid),
      .waddr(stage_victim),
      .wdata(stage_word)
  );

  // ==========================================================================
  // Entry write
  // ==========================================================================
  // The timer and the flow word are written a cycle after the sweep's record,
  // from registers, at an index taken from the free list.
  reg                alloc_valid;
  reg [  HOLD_W-1:0] alloc_index;
  reg [EL_FCE_W-1:0] alloc_word;

  assign free_pop = off_valid && off_hold && free_valid && !init_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
    end else begin
      alloc_valid <= free_pop;
    end
  end

  always @(posedge clk) begin
    alloc_index <= free_head;
    alloc_word  <= off_word;
  end

  // ==========================================================================
  // Timer and flow RAMs
  // ==========================================================================
  reg  [  HOLD_W-1:0] scan_cursor;
  wire                scan_read;
  wire [EL_FCE_W-1:0] timer_rdata;
  wire                fetch_read;
  reg  [  HOLD_W-1:0] due_index;
  wire [  WORD_W-1:0] word_rdata;

  el_ram_1r1w #(
      .WIDTH(EL_FCE_W),
      .DEPTH(HOLDS)
  ) u_timer (
      .clk  (clk),
      .re   (scan_read),
      .raddr(scan_cursor),
      .rdata(timer_rdata),
      .we   (alloc_valid),
      .waddr(alloc_index),
      .wdata(alloc_word)
  );

  el_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(HOLDS)
  ) u_word (
      .clk  (clk),
      .re   (fetch_read),
      .raddr(due_index),
      .rdata(word_rdata),
      .we   (alloc_valid),
      .waddr(alloc_index),
      .wdata(stage_rdata)
  );

  // ==========================================================================
  // Scan
  // ==========================================================================
  // One entry is read per cycle. A due entry stops the scan, leaves the table
  // and has its flow word read into the lookup register. The scan resumes
  // after it once the lookup is taken.
  reg [       HOLDS-1:0] entry_valid;
  reg [HOLD_COUNT_W-1:0] used_count;
  reg                    fetch_valid;
  reg                    s1_valid;
  reg [      HOLD_W-1:0] s1_index;
  reg                    s2_valid;
  reg [      HOLD_W-1:0] s2_index;
  reg [    EL_FCE_W-1:0] s2_word;
  reg [    EL_FCE_W-1:0] due_word;

  reg [   EL_TIME_W-1:0] now_q;
  reg [   EL_TIME_W-1:0] timeout_q;
  always @(posedge clk) begin
    now_q     <= now;
    timeout_q <= cfg_hold_timeout;
  end

  wire [31:0] hold_age = now_q - s2_word[EL_FCE_SINCE_LSB+:32];
  wire        due = s2_valid && (hold_age >= timeout_q);
  reg         load_valid;
  assign scan_read = !init_busy && !quiesce && !lookup_valid && !fetch_valid && !load_valid &&
      (used_count != {HOLD_COUNT_W{1'b0}});
  assign fetch_read = fetch_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cursor <= {HOLD_W{1'b0}};
      s1_valid    <= 1'b0;
      s2_valid    <= 1'b0;
      fetch_valid <= 1'b0;
      load_valid  <= 1'b0;
    end else begin
      if (due) begin
        scan_cursor <= (s2_index == INDEX_LAST) ? {HOLD_W{1'b0}} : s2_index + 1'b1;
      end else if (scan_read) begin
        scan_cursor <= (scan_cursor == INDEX_LAST) ? {HOLD_W{1'b0}} : scan_cursor + 1'b1;
      end
      // the valid bit is taken with the read, so an entry written meanwhile
      // waits for the next pass
      s1_valid    <= scan_read && !due && entry_valid[scan_cursor];
      s2_valid    <= s1_valid && !due;
      fetch_valid <= due;
      load_valid  <= fetch_valid;
    end
  end

  always @(posedge clk) begin
    s1_index <= scan_cursor;
    s2_index <= s1_index;
    s2_word  <= timer_rdata;
    if (due) begin
      due_index <= s2_index;
      due_word  <= s2_word;
    end
  end

  // ==========================================================================
  // Entry state and reservations
  // ==========================================================================
  // Every eviction reserves an entry in L3. The sweep's record of a victim
  // that holds nothing returns it, one that holds keeps it as its entry.
  // The count is compared with one entry spare for the eviction in L3.
  reg [HOLD_COUNT_W-1:0] reserved;
  wire release_one = off_valid && !free_pop;
  wire [HOLD_COUNT_W-1:0] reserved_next = reserved +
      {{(HOLD_COUNT_W - 1) {1'b0}}, evict_valid} -
      {{(HOLD_COUNT_W - 1) {1'b0}}, release_one} -
      {{(HOLD_COUNT_W - 1) {1'b0}}, fetch_valid};

  assign free_push  = fetch_valid;
  assign free_index = due_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {HOLDS{1'b0}};
      used_count  <= {HOLD_COUNT_W{1'b0}};
      reserved    <= {HOLD_COUNT_W{1'b0}};
      hold_room   <= 1'b0;
    end else begin
      if (alloc_valid) entry_valid[alloc_index] <= 1'b1;
      if (fetch_valid) entry_valid[due_index] <= 1'b0;
      used_count <= used_count + {{(HOLD_COUNT_W - 1) {1'b0}}, alloc_valid} -
          {{(HOLD_COUNT_W - 1) {1'b0}}, fetch_valid};
      reserved <= reserved_next;
      hold_room <= !init_busy && (reserved_next < ROOM_LIMIT);
    end
  end

  // A fill held for want of a victim tries again once an entry is returned,
  // and, while the table is full, once a way stops holding segments.
  reg retry_now;
  reg retry_late;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_now  <= 1'b0;
      retry_late <= 1'b0;
    end else begin
      retry_now  <= release_one || fetch_valid || (!hold_room && (|(bank_we & ~bank_bit)));
      retry_late <= retry_now;
    end
  end
  assign retry = retry_now || retry_late;

  // ==========================================================================
  // Lookup register
  // ==========================================================================
  reg [EL_FCE_W-1:0] lookup_word;
  reg [  WORD_W-1:0] lookup_flow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else if (load_valid) begin
      lookup_valid <= 1'b1;
    end else if (lookup_ready) begin
      lookup_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_valid) begin
      lookup_word <= due_word;
      lookup_flow <= word_rdata;
    end
  end

  reg [EL_AUX_W-1:0] aux_word;
  always @* begin
    aux_word = {EL_AUX_W{1'b0}};
    aux_word[EL_AUX_LOWSEQ_LSB+:32] = lookup_word[EL_FCE_LOW_LSB+:32];
    aux_word[EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = lookup_word[EL_FCE_COUNT_LSB+:EL_AUX_COUNT_W];
  end

  assign lookup_key     = lookup_flow[0+:KEY_W];
  assign lookup_bucket1 = lookup_flow[KEY_W+:BUCKET_W];
  assign lookup_bucket2 = lookup_flow[KEY_W+BUCKET_W+:BUCKET_W];
  assign lookup_fp      = lookup_flow[KEY_W+2*BUCKET_W+:FP_W];
  assign lookup_dir     = lookup_word[EL_FCE_DIR];
  assign lookup_aux     = aux_word;

  // the timer fields above the lowest sequence, count and direction are the
  // start time, compared in the scan only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_FCE_W-1:0] unused_word = lookup_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = !init_busy && !alloc_valid && !s1_valid && !s2_valid && !fetch_valid &&
      !load_valid && !lookup_valid;

endmodule
