// ============================================================================
// el_axi_order_chk.sv : AXI arbiter order and routing against queues
// ============================================================================

module el_axi_order_chk #(
    parameter int CLIENTS      = 4,
    parameter int ADDR_WIDTH   = 40,
    parameter int DATA_WIDTH   = 256,
    parameter int TAG_WIDTH    = 5,
    parameter int CLIENT_WIDTH = 3,
    parameter int LEN_WIDTH    = 8,
    parameter int ORDER_DEPTH  = 8,
    parameter int QUEUE_DEPTH  = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [               CLIENTS-1:0] c_awvalid,
    input logic [               CLIENTS-1:0] c_awready,
    input logic [     CLIENTS*TAG_WIDTH-1:0] c_awtag,
    input logic [    CLIENTS*ADDR_WIDTH-1:0] c_awaddr,
    input logic [     CLIENTS*LEN_WIDTH-1:0] c_awlen,
    input logic [               CLIENTS-1:0] c_wvalid,
    input logic [               CLIENTS-1:0] c_wready,
    input logic [    CLIENTS*DATA_WIDTH-1:0] c_wdata,
    input logic [               CLIENTS-1:0] c_wlast,
    input logic [               CLIENTS-1:0] c_bvalid,
    input logic [               CLIENTS-1:0] c_bready,
    input logic [     CLIENTS*TAG_WIDTH-1:0] c_btag,
    input logic [             CLIENTS*2-1:0] c_bresp,
    input logic [               CLIENTS-1:0] c_rvalid,
    input logic [               CLIENTS-1:0] c_rready,
    input logic [     CLIENTS*TAG_WIDTH-1:0] c_rtag,
    input logic [    CLIENTS*DATA_WIDTH-1:0] c_rdata,
    input logic [             CLIENTS*2-1:0] c_rresp,
    input logic [               CLIENTS-1:0] c_rlast,
    input logic                              m_awvalid,
    input logic                              m_awready,
    input logic [CLIENT_WIDTH+TAG_WIDTH-1:0] m_awid,
    input logic [            ADDR_WIDTH-1:0] m_awaddr,
    input logic [             LEN_WIDTH-1:0] m_awlen,
    input logic                              m_wvalid,
    input logic                              m_wready,
    input logic [            DATA_WIDTH-1:0] m_wdata,
    input logic                              m_wlast,
    input logic                              m_bvalid,
    input logic                              m_bready,
    input logic [CLIENT_WIDTH+TAG_WIDTH-1:0] m_bid,
    input logic [                       1:0] m_bresp,
    input logic                              m_rvalid,
    input logic                              m_rready,
    input logic [CLIENT_WIDTH+TAG_WIDTH-1:0] m_rid,
    input logic [            DATA_WIDTH-1:0] m_rdata,
    input logic [                       1:0] m_rresp,
    input logic                              m_rlast
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int ID_WIDTH = CLIENT_WIDTH + TAG_WIDTH;
  localparam int AW_WIDTH = ID_WIDTH + ADDR_WIDTH + LEN_WIDTH;
  localparam int W_WIDTH = DATA_WIDTH + 1;
  localparam int B_WIDTH = ID_WIDTH + 2;
  localparam int R_WIDTH = ID_WIDTH + DATA_WIDTH + 3;
  localparam int ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 2);
  localparam int QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 2);

  // ==========================================================================
  // Client side handshakes
  // ==========================================================================
  logic [CLIENTS-1:0] aw_take;
  logic [CLIENTS-1:0] w_take;
  logic [CLIENTS-1:0] b_take;
  logic [CLIENTS-1:0] r_take;
  logic [CLIENT_WIDTH-1:0] aw_client;
  logic [CLIENT_WIDTH-1:0] w_client;
  logic [AW_WIDTH-1:0] aw_word;
  logic [W_WIDTH-1:0] w_word;

  assign aw_take = c_awvalid & c_awready;
  assign w_take  = c_wvalid & c_wready;
  assign b_take  = c_bvalid & c_bready;
  assign r_take  = c_rvalid & c_rready;

  always_comb begin
    aw_client = '0;
    w_client  = '0;
    aw_word   = '0;
    w_word    = '0;
    for (int i = 0; i < CLIENTS; i++) begin
      if (aw_take[i]) begin
        aw_client = CLIENT_WIDTH'(i);
        aw_word = {
          CLIENT_WIDTH'(i),
          c_awtag[i*TAG_WIDTH+:TAG_WIDTH],
          c_awaddr[i*ADDR_WIDTH+:ADDR_WIDTH],
          c_awlen[i*LEN_WIDTH+:LEN_WIDTH]
        };
      end
      if (w_take[i]) begin
        w_client = CLIENT_WIDTH'(i);
        w_word   = {c_wdata[i*DATA_WIDTH+:DATA_WIDTH], c_wlast[i]};
      end
    end
  end

  // ==========================================================================
  // Reference queues
  // ==========================================================================
  // Burst order of granted write addresses, by client
  logic [ORDER_DEPTH-1:0][CLIENT_WIDTH-1:0] order_data;
  logic [ORDER_COUNT_WIDTH-1:0] order_count;
  logic order_push;
  logic order_pop;

  assign order_push = (aw_take != '0);
  assign order_pop  = (w_take & c_wlast) != '0;

  // Words between the client ports and m_axi
  logic [QUEUE_DEPTH-1:0][AW_WIDTH-1:0] aw_data;
  logic [QUEUE_DEPTH-1:0][W_WIDTH-1:0] w_data;
  logic [QUEUE_DEPTH-1:0][B_WIDTH-1:0] b_data;
  logic [QUEUE_DEPTH-1:0][R_WIDTH-1:0] r_data;
  logic [QUEUE_COUNT_WIDTH-1:0] aw_count;
  logic [QUEUE_COUNT_WIDTH-1:0] w_count;
  logic [QUEUE_COUNT_WIDTH-1:0] b_count;
  logic [QUEUE_COUNT_WIDTH-1:0] r_count;
  logic aw_issue;
  logic w_issue;
  logic b_arrive;
  logic r_arrive;
  logic b_leave;
  logic r_leave;

  assign aw_issue = m_awvalid && m_awready;
  assign w_issue  = m_wvalid && m_wready;
  assign b_arrive = m_bvalid && m_bready;
  assign r_arrive = m_rvalid && m_rready;
  assign b_leave  = (b_take != '0);
  assign r_leave  = (r_take != '0);

  // Write bursts whose address has been issued and whose last beat has not
  logic [ORDER_COUNT_WIDTH-1:0] aw_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count <= '0;
      aw_count    <= '0;
      w_count     <= '0;
      b_count     <= '0;
      r_count     <= '0;
      aw_ahead    <= '0;
    end else begin
      order_count <= order_count + ORDER_COUNT_WIDTH'(order_push) - ORDER_COUNT_WIDTH'(order_pop);
      aw_count <= aw_count + QUEUE_COUNT_WIDTH'(order_push) - QUEUE_COUNT_WIDTH'(aw_issue);
      w_count <= w_count + QUEUE_COUNT_WIDTH'(w_take != '0) - QUEUE_COUNT_WIDTH'(w_issue);
      b_count <= b_count + QUEUE_COUNT_WIDTH'(b_arrive) - QUEUE_COUNT_WIDTH'(b_leave);
      r_count <= r_count + QUEUE_COUNT_WIDTH'(r_arrive) - QUEUE_COUNT_WIDTH'(r_leave);
      aw_ahead <= aw_ahead + ORDER_COUNT_WIDTH'(aw_issue) - ORDER_COUNT_WIDTH'(w_issue && m_wlast);
    end
  end

  always_ff @(posedge clk) begin
    if (order_pop) begin
      for (int i = 0; i < ORDER_DEPTH - 1; i++) order_data[i] <= order_data[i+1];
    end
    if (order_push) order_data[order_count-ORDER_COUNT_WIDTH'(order_pop)] <= aw_client;

    if (aw_issue) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) aw_data[i] <= aw_data[i+1];
    end
    if (order_push) aw_data[aw_count-QUEUE_COUNT_WIDTH'(aw_issue)] <= aw_word;

    if (w_issue) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) w_data[i] <= w_data[i+1];
    end
    if (w_take != '0) w_data[w_count-QUEUE_COUNT_WIDTH'(w_issue)] <= w_word;

    if (b_leave) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) b_data[i] <= b_data[i+1];
    end
    if (b_arrive) b_data[b_count-QUEUE_COUNT_WIDTH'(b_leave)] <= {m_bid, m_bresp};

    if (r_leave) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) r_data[i] <= r_data[i+1];
    end
    if (r_arrive) r_data[r_count-QUEUE_COUNT_WIDTH'(r_leave)] <= {m_rid, m_rdata, m_rresp, m_rlast};
  end

  // Heads
  logic [CLIENT_WIDTH-1:0] order_head;
  logic [AW_WIDTH-1:0] aw_head;
  logic [W_WIDTH-1:0] w_head;
  logic [B_WIDTH-1:0] b_head;
  logic [R_WIDTH-1:0] r_head;
  logic [CLIENT_WIDTH-1:0] b_client;
  logic [CLIENT_WIDTH-1:0] r_client;
  logic [CLIENTS-1:0] b_route;
  logic [CLIENTS-1:0] r_route;
  logic b_words_ok;
  logic r_words_ok;

  assign order_head = order_data[0];
  assign aw_head    = aw_data[0];
  assign w_head     = w_data[0];
  assign b_head     = b_data[0];
  assign r_head     = r_data[0];
  assign b_client   = b_head[B_WIDTH-1-:CLIENT_WIDTH];
  assign r_client   = r_head[R_WIDTH-1-:CLIENT_WIDTH];

  always_comb begin
    b_route    = '0;
    r_route    = '0;
    b_words_ok = 1'b1;
    r_words_ok = 1'b1;
    for (int i = 0; i < CLIENTS; i++) begin
      b_route[i] = (b_count != '0) && (int'(b_client) == i);
      r_route[i] = (r_count != '0) && (int'(r_client) == i);
      if (c_bvalid[i] && ({c_btag[i*TAG_WIDTH+:TAG_WIDTH], c_bresp[i*2+:2]} !=
                          b_head[TAG_WIDTH+1:0])) begin
        b_words_ok = 1'b0;
      end
      if (c_rvalid[i] && ({c_rtag[i*TAG_WIDTH+:TAG_WIDTH], c_rdata[i*DATA_WIDTH+:DATA_WIDTH],
                           c_rresp[i*2+:2], c_rlast[i]} != r_head[R_WIDTH-CLIENT_WIDTH-1:0])) begin
        r_words_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One write address and one write beat per cycle
  assert property (@(posedge clk) disable iff (!rst_n) (aw_take & (aw_take - 1'b1)) == '0)
  else $error("el_axi_order_chk: two write addresses taken in one cycle in %m");

  assert property (@(posedge clk) disable iff (!rst_n) (w_take & (w_take - 1'b1)) == '0)
  else $error("el_axi_order_chk: two write beats taken in one cycle in %m");

  // Write order depth
  assert property (@(posedge clk) disable iff (!rst_n) !order_push || (int'(order_count) < ORDER_DEPTH))
  else $error("el_axi_order_chk: write address taken past the order depth in %m");

  // Write data only from the client of the oldest open burst
  assert property (@(posedge clk) disable iff (!rst_n)
      (w_take == '0) || ((order_count != '0) && (w_client == order_head)))
  else $error("el_axi_order_chk: write data taken out of write address order in %m");

  // Write addresses leave in order, none lost or duplicated
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_awvalid || ((aw_count != '0) && ({m_awid, m_awaddr, m_awlen} == aw_head)))
  else $error("el_axi_order_chk: m_axi write address differs from the one taken in %m");

  // Write beats leave in order, none lost or duplicated
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_wvalid || ((w_count != '0) && ({m_wdata, m_wlast} == w_head)))
  else $error("el_axi_order_chk: m_axi write beat differs from the one taken in %m");

  // Write data after its address
  assert property (@(posedge clk) disable iff (!rst_n) !m_wvalid || (aw_ahead != '0))
  else $error("el_axi_order_chk: write data ahead of its address on m_axi in %m");

  // Write responses routed in arrival order
  assert property (@(posedge clk) disable iff (!rst_n) (c_bvalid == b_route) && b_words_ok)
  else $error("el_axi_order_chk: write response lost, duplicated or misrouted in %m");

  // Read beats routed in arrival order
  assert property (@(posedge clk) disable iff (!rst_n) (c_rvalid == r_route) && r_words_ok)
  else $error("el_axi_order_chk: read beat lost, duplicated or misrouted in %m");

  // Model room
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(aw_count) <= QUEUE_DEPTH) && (int'(w_count) <= QUEUE_DEPTH) &&
      (int'(b_count) <= QUEUE_DEPTH) && (int'(r_count) <= QUEUE_DEPTH))
  else $error("el_axi_order_chk: more words inside the arbiter than its slices hold in %m");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  cover property (@(posedge clk) disable iff (!rst_n) int'(order_count) == ORDER_DEPTH);

  cover property (@(posedge clk) disable iff (!rst_n) (w_take != '0) && !order_pop);

  cover property (@(posedge clk) disable iff (!rst_n) b_leave && r_leave);

endmodule
