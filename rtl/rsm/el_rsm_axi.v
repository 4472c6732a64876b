// ============================================================================
// el_rsm_axi.v : DRAM port merge and pending-write table
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_axi #(
    parameter integer ENGINES  = EL_RSM_ENGINES,
    parameter integer ENGINE_W = EL_RSM_ENGINE_W
) (
    input wire clk,
    input wire rst_n,

    // command engine writes
    input  wire [              ENGINES-1:0] ctl_wq_valid,
    output wire [              ENGINES-1:0] ctl_wq_ready,
    input  wire [ENGINES*EL_AXI_ADDR_W-1:0] ctl_wq_addr,
    input  wire [ ENGINES*EL_AXI_LEN_W-1:0] ctl_wq_len,
    input  wire [              ENGINES-1:0] ctl_wq_block,
    input  wire [              ENGINES-1:0] ctl_w_valid,
    output wire [              ENGINES-1:0] ctl_w_ready,
    input  wire [ENGINES*EL_AXI_DATA_W-1:0] ctl_w_data,

    // free-block stack writes
    input  wire                     free_wq_valid,
    output wire                     free_wq_ready,
    input  wire [EL_AXI_ADDR_W-1:0] free_wq_addr,
    input  wire [ EL_AXI_LEN_W-1:0] free_wq_len,
    input  wire                     free_w_valid,
    output wire                     free_w_ready,
    input  wire [EL_AXI_DATA_W-1:0] free_w_data,

    // reads
    input  wire [              ENGINES-1:0] ctl_rq_valid,
    output wire [              ENGINES-1:0] ctl_rq_ready,
    input  wire [ENGINES*EL_AXI_ADDR_W-1:0] ctl_rq_addr,
    input  wire [ ENGINES*EL_AXI_LEN_W-1:0] ctl_rq_len,
    input  wire [ ENGINES*EL_AXI_TAG_W-1:0] ctl_rq_tag,
    input  wire                             free_rq_valid,
    output wire                             free_rq_ready,
    input  wire [        EL_AXI_ADDR_W-1:0] free_rq_addr,

    // read data to every requester
    output wire                     rd_valid,
    output wire [ EL_AXI_TAG_W-1:0] rd_tag,
    output wire [EL_AXI_DATA_W-1:0] rd_data,
    output wire                     rd_error,
    output wire                     rd_last,

    // blocks with a write not yet answered or answered with an error
    input  wire [ENGINES*EL_RSM_GRANULE_W-1:0] mark_granule,
    output reg  [                 ENGINES-1:0] mark_pending,
    output reg  [                 ENGINES-1:0] mark_hit,
    input  wire                                mark_clear,
    input  wire [        EL_RSM_GRANULE_W-1:0] mark_clear_granule,

    // write responses of the free-block stack and of list records
    output wire               free_b_valid,
    output wire               free_b_error,
    output wire [ENGINES-1:0] list_b_valid,
    output wire               list_b_error,

    output wire pend_empty,
    output wire port_idle,

    // client port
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
    input  wire [              1:0] axi_bresp,
    input  wire                     axi_arready,
    output wire                     axi_arvalid,
    output wire [ EL_AXI_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,
    input  wire                     axi_rvalid,
    output wire                     axi_rready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_rtag,
    input  wire [EL_AXI_DATA_W-1:0] axi_rdata,
    input  wire [              1:0] axi_rresp,
    input  wire                     axi_rlast
);

  localparam integer PEND_IDX_W = EL_RSM_PEND_COUNT_W - 1;
  localparam [EL_RSM_PEND_COUNT_W-1:0] PEND_FULL = EL_RSM_PEND_DEPTH[EL_RSM_PEND_COUNT_W-1:0];
  localparam integer GW = EL_RSM_GRANULE_W;

  // the offset inside the granule is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [GW-1:0] granule_of(input [EL_AXI_ADDR_W-1:0] addr);
    granule_of = addr[EL_AXI_ADDR_W-1:EL_RSM_GRANULE_LSB];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [ENGINE_W-1:0] index_of(input [ENGINES-1:0] onehot);
    integer position;
    begin
      index_of = {ENGINE_W{1'b0}};
      for (position = 0; position < ENGINES; position = position + 1) begin
        if (onehot[position]) index_of = position[ENGINE_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Pending-write table
  // ==========================================================================
  // One tag for every write, so responses return in issue order and the
  // table is a queue of 2 KiB granules. Every burst stays in one granule.
  // Each entry names the engine that wrote it, which takes its response.
  reg  [                 GW-1:0] pend_granule                        [0:EL_RSM_PEND_DEPTH-1];
  reg  [           ENGINE_W-1:0] pend_owner                          [0:EL_RSM_PEND_DEPTH-1];
  reg  [  EL_RSM_PEND_DEPTH-1:0] pend_valid;
  reg  [  EL_RSM_PEND_DEPTH-1:0] pend_block;
  reg  [  EL_RSM_PEND_DEPTH-1:0] pend_free;
  reg  [         PEND_IDX_W-1:0] pend_head;
  reg  [         PEND_IDX_W-1:0] pend_tail;
  reg  [EL_RSM_PEND_COUNT_W-1:0] pend_count;

  reg  [  EL_RSM_WR_STATE_W-1:0] w_state;
  reg                            w_owner_free;
  reg  [           ENGINE_W-1:0] w_owner;
  reg                            aw_block_r;
  reg  [       EL_AXI_LEN_W-1:0] w_left;
  reg                            aw_valid_r;
  reg  [      EL_AXI_ADDR_W-1:0] aw_addr_r;
  reg  [       EL_AXI_LEN_W-1:0] aw_len_r;

  wire                           aw_fire = aw_valid_r && axi_awready;
  wire                           b_fire = axi_bvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= {EL_RSM_PEND_DEPTH{1'b0}};
      pend_head  <= {PEND_IDX_W{1'b0}};
      pend_tail  <= {PEND_IDX_W{1'b0}};
      pend_count <= {EL_RSM_PEND_COUNT_W{1'b0}};
    end else begin
      if (aw_fire) begin
        pend_valid[pend_tail] <= 1'b1;
        pend_tail <= pend_tail + 1'b1;
      end
      if (b_fire) begin
        pend_valid[pend_head] <= 1'b0;
        pend_head <= pend_head + 1'b1;
      end
      pend_count <= pend_count + {{(EL_RSM_PEND_COUNT_W - 1) {1'b0}}, aw_fire} -
          {{(EL_RSM_PEND_COUNT_W - 1) {1'b0}}, b_fire};
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      pend_granule[pend_tail] <= granule_of(aw_addr_r);
      pend_owner[pend_tail]   <= w_owner;
      pend_block[pend_tail]   <= aw_block_r;
      pend_free[pend_tail]    <= w_owner_free;
    end
  end

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  // The stack goes first, and the engines take turns. A burst holds the
  // write channel from its address to its last beat.
  wire [ENGINES-1:0] wq_grant;
  wire aw_idle = (w_state == EL_RSM_WR_IDLE) && (pend_count != PEND_FULL);
  wire aw_pick_free = free_wq_valid;
  wire aw_load = aw_idle && (free_wq_valid || (|ctl_wq_valid));
  wire [ENGINE_W-1:0] aw_pick = index_of(wq_grant);
  wire [EL_AXI_ADDR_W-1:0] aw_pick_addr = aw_pick_free ? free_wq_addr :
      ctl_wq_addr[aw_pick*EL_AXI_ADDR_W+:EL_AXI_ADDR_W];
  wire w_fire = axi_wvalid && axi_wready;

  el_rr_arb #(
      .N(ENGINES)
  ) u_wq_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ctl_wq_valid),
      .grant (wq_grant),
      .accept(aw_load && !aw_pick_free)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_state      <= EL_RSM_WR_IDLE;
      w_owner_free <= 1'b0;
      w_owner      <= {ENGINE_W{1'b0}};
      w_left       <= {EL_AXI_LEN_W{1'b0}};
      aw_valid_r   <= 1'b0;
    end else begin
      case (w_state)
        EL_RSM_WR_IDLE: begin
          if (aw_load) begin
            w_state      <= EL_RSM_WR_ADDR;
            w_owner_free <= aw_pick_free;
            w_owner      <= aw_pick;
            aw_valid_r   <= 1'b1;
          end
        end
        EL_RSM_WR_ADDR: begin
          if (aw_fire) begin
            w_state    <= EL_RSM_WR_DATA;
            w_left     <= aw_len_r;
            aw_valid_r <= 1'b0;
          end
        end
        default: begin
          if (w_fire) begin
            w_left <= w_left - 1'b1;
            if (w_left == {EL_AXI_LEN_W{1'b0}}) begin
              w_state <= EL_RSM_WR_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_r  <= aw_pick_addr;
      aw_len_r   <= aw_pick_free ? free_wq_len : ctl_wq_len[aw_pick*EL_AXI_LEN_W+:EL_AXI_LEN_W];
      aw_block_r <= !aw_pick_free && ctl_wq_block[aw_pick];
    end
  end

  assign free_wq_ready = aw_load && aw_pick_free;
  assign ctl_wq_ready  = (aw_load && !aw_pick_free) ? wq_grant : {ENGINES{1'b0}};

  assign axi_awvalid   = aw_valid_r;
  assign axi_awtag     = EL_RSM_TAG_WRITE;
  assign axi_awaddr    = aw_addr_r;
  assign axi_awlen     = aw_len_r;

  wire w_open = (w_state == EL_RSM_WR_DATA);
  wire [ENGINES-1:0] w_owner_hot = {{(ENGINES - 1) {1'b0}}, 1'b1} << w_owner;
  assign axi_wvalid = w_open && (w_owner_free ? free_w_valid : ctl_w_valid[w_owner]);
  assign axi_wdata = w_owner_free ? free_w_data : ctl_w_data[w_owner*EL_AXI_DATA_W+:EL_AXI_DATA_W];
  assign axi_wlast = (w_left == {EL_AXI_LEN_W{1'b0}});
  assign free_w_ready = w_open && w_owner_free && axi_wready;
  assign ctl_w_ready = (w_open && !w_owner_free && axi_wready) ? w_owner_hot : {ENGINES{1'b0}};
  assign axi_bready = 1'b1;

  // ==========================================================================
  // Pending checks
  // ==========================================================================
  // A read waits while a write to its granule is queued, presented or being
  // loaded; a block goes back to the cache only when no write to it is.
  wire [GW-1:0] aw_granule = granule_of(aw_addr_r);
  wire [GW-1:0] load_granule = granule_of(aw_pick_addr);
  wire [GW-1:0] free_granule = granule_of(free_rq_addr);

  reg free_hit;
  reg [ENGINES-1:0] ctl_hit;
  reg [GW-1:0] query_granule;
  integer engine;
  integer pend_index;
  always @* begin
    free_hit = (aw_load && (load_granule == free_granule)) ||
        ((w_state == EL_RSM_WR_ADDR) && (aw_granule == free_granule));
    for (pend_index = 0; pend_index < EL_RSM_PEND_DEPTH; pend_index = pend_index + 1) begin
      if (pend_valid[pend_index] && (pend_granule[pend_index] == free_granule)) free_hit = 1'b1;
    end
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      query_granule = granule_of(ctl_rq_addr[engine*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]);
      ctl_hit[engine] = (aw_load && (load_granule == query_granule)) ||
          ((w_state == EL_RSM_WR_ADDR) && (aw_granule == query_granule));
      mark_pending[engine] = (aw_load && (load_granule == mark_granule[engine*GW+:GW])) ||
          ((w_state == EL_RSM_WR_ADDR) && (aw_granule == mark_granule[engine*GW+:GW]));
      for (pend_index = 0; pend_index < EL_RSM_PEND_DEPTH; pend_index = pend_index + 1) begin
        if (pend_valid[pend_index] && (pend_granule[pend_index] == query_granule)) begin
          ctl_hit[engine] = 1'b1;
        end
        if (pend_valid[pend_index] && (pend_granule[pend_index] == mark_granule[engine*GW+:GW])) begin
          mark_pending[engine] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  reg                      ar_valid_r;
  reg  [EL_AXI_ADDR_W-1:0] ar_addr_r;
  reg  [ EL_AXI_LEN_W-1:0] ar_len_r;
  reg  [ EL_AXI_TAG_W-1:0] ar_tag_r;

  wire [      ENGINES-1:0] rq_grant;
  wire                     free_rd_ok = free_rq_valid && !free_hit;
  wire [      ENGINES-1:0] ctl_rd_ok = ctl_rq_valid & ~ctl_hit;
  wire                     ar_load = !ar_valid_r && (free_rd_ok || (|ctl_rd_ok));
  wire [     ENGINE_W-1:0] ar_pick = index_of(rq_grant);

  el_rr_arb #(
      .N(ENGINES)
  ) u_rq_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ctl_rd_ok),
      .grant (rq_grant),
      .accept(ar_load && !free_rd_ok)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_addr_r <= free_rd_ok ? free_rq_addr : ctl_rq_addr[ar_pick*EL_AXI_ADDR_W+:EL_AXI_ADDR_W];
      ar_len_r  <= free_rd_ok ? {EL_AXI_LEN_W{1'b0}} : ctl_rq_len[ar_pick*EL_AXI_LEN_W+:EL_AXI_LEN_W];
      ar_tag_r <= free_rd_ok ? EL_RSM_TAG_STACK : ctl_rq_tag[ar_pick*EL_AXI_TAG_W+:EL_AXI_TAG_W];
    end
  end

  assign free_rq_ready = ar_load && free_rd_ok;
  assign ctl_rq_ready  = (ar_load && !free_rd_ok) ? rq_grant : {ENGINES{1'b0}};

  assign axi_arvalid   = ar_valid_r;
  assign axi_araddr    = ar_addr_r;
  assign axi_arlen     = ar_len_r;
  assign axi_artag     = ar_tag_r;

  // ==========================================================================
  // Failed block writes
  // ==========================================================================
  // A block whose write was answered with an error is marked until it
  // returns to the free cache, so that its hold drops the segment.
  localparam integer MARKS = EL_RSM_MARKS;

  reg [GW-1:0] mark_table[0:MARKS-1];
  reg [MARKS-1:0] mark_valid;
  reg [MARKS-1:0] clear_match;
  reg [MARKS-1:0] mark_free_pick;

  wire [GW-1:0] b_granule = pend_granule[pend_head];
  wire b_error = b_fire && axi_bresp[1] && pend_block[pend_head];

  integer mark_index;
  integer mark_engine;
  always @* begin
    clear_match = {MARKS{1'b0}};
    mark_free_pick = {MARKS{1'b0}};
    for (mark_index = MARKS - 1; mark_index >= 0; mark_index = mark_index - 1) begin
      clear_match[mark_index] = mark_valid[mark_index] && (mark_table[mark_index] == mark_clear_granule);
      if (!mark_valid[mark_index]) begin
        mark_free_pick = {MARKS{1'b0}};
        mark_free_pick[mark_index] = 1'b1;
      end
    end
    for (mark_engine = 0; mark_engine < ENGINES; mark_engine = mark_engine + 1) begin
      mark_hit[mark_engine] = 1'b0;
      for (mark_index = 0; mark_index < MARKS; mark_index = mark_index + 1) begin
        if (mark_valid[mark_index] && (mark_table[mark_index] == mark_granule[mark_engine*GW+:GW])) begin
          mark_hit[mark_engine] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid <= {MARKS{1'b0}};
    end else begin
      if (mark_clear) begin
        mark_valid <= mark_valid & ~clear_match;
      end
      if (b_error) begin
        mark_valid <= (mark_clear ? (mark_valid & ~clear_match) : mark_valid) | mark_free_pick;
      end
    end
  end

  integer write_index;
  always @(posedge clk) begin
    for (write_index = 0; write_index < MARKS; write_index = write_index + 1) begin
      if (b_error && mark_free_pick[write_index]) begin
        mark_table[write_index] <= b_granule;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Every read is issued only with room for its data, so rready stays high
  // and the shared response queue of the arbiter never waits on this unit.
  assign axi_rready = 1'b1;
  assign rd_valid   = axi_rvalid;
  assign rd_tag     = axi_rtag;
  assign rd_data    = axi_rdata;
  assign rd_error   = axi_rresp[1];

  // SLVERR and DECERR both set bit 1 of a response
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_resp = ^{axi_bresp[0], axi_rresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_last = axi_rlast;

  // ==========================================================================
  // Write responses
  // ==========================================================================
  wire b_list = b_fire && !pend_free[pend_head] && !pend_block[pend_head];
  wire [ENGINES-1:0] b_owner_hot = {{(ENGINES - 1) {1'b0}}, 1'b1} << pend_owner[pend_head];

  assign free_b_valid = b_fire && pend_free[pend_head];
  assign free_b_error = free_b_valid && axi_bresp[1];
  assign list_b_valid = b_list ? b_owner_hot : {ENGINES{1'b0}};
  assign list_b_error = b_list && axi_bresp[1];

  assign pend_empty = (pend_count == {EL_RSM_PEND_COUNT_W{1'b0}});
  assign port_idle = (w_state == EL_RSM_WR_IDLE) && !ar_valid_r;

endmodule
