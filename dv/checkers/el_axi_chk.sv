// ============================================================================
// el_axi_chk.sv : AXI4 master port protocol and ordering checker
// ============================================================================

module el_axi_chk #(
    parameter int ID_WIDTH   = 8,
    parameter int ADDR_WIDTH = 40,
    parameter int DATA_WIDTH = 256,
    parameter int CLIENT_LSB = 5,
    parameter int BEAT_BYTES = 32,
    // client allowed partial strobes on one-beat writes, -1 for any write
    parameter int STROBE_CLIENT = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    awvalid,
    input logic                    awready,
    input logic [    ID_WIDTH-1:0] awid,
    input logic [  ADDR_WIDTH-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  DATA_WIDTH-1:0] wdata,
    input logic [DATA_WIDTH/8-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready,
    input logic [    ID_WIDTH-1:0] bid,
    input logic [             1:0] bresp,
    input logic                    arvalid,
    input logic                    arready,
    input logic [    ID_WIDTH-1:0] arid,
    input logic [  ADDR_WIDTH-1:0] araddr,
    input logic [             7:0] arlen,
    input logic [             2:0] arsize,
    input logic [             1:0] arburst,
    input logic                    rvalid,
    input logic                    rready,
    input logic [    ID_WIDTH-1:0] rid,
    input logic [  DATA_WIDTH-1:0] rdata,
    input logic [             1:0] rresp,
    input logic                    rlast
);

  localparam int IDS = 1 << ID_WIDTH;
  localparam longint PAGE_BYTES = 4096;

  typedef struct {
    int     client;
    longint first;
    longint last;
  } range_t;

  // ==========================================================================
  // Handshake rules
  // ==========================================================================
  el_hs_chk #(
      .WIDTH(ID_WIDTH + ADDR_WIDTH + 8 + 3 + 2)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (awvalid),
      .ready  (awready),
      .payload({awid, awaddr, awlen, awsize, awburst})
  );

  el_hs_chk #(
      .WIDTH(DATA_WIDTH + DATA_WIDTH / 8 + 1)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wvalid),
      .ready  (wready),
      .payload({wdata, wstrb, wlast})
  );

  el_hs_chk #(
      .WIDTH(ID_WIDTH + 2)
  ) u_b_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bvalid),
      .ready  (bready),
      .payload({bid, bresp})
  );

  el_hs_chk #(
      .WIDTH(ID_WIDTH + ADDR_WIDTH + 8 + 3 + 2)
  ) u_ar_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, araddr, arlen, arsize, arburst})
  );

  el_hs_chk #(
      .WIDTH(ID_WIDTH + DATA_WIDTH + 2 + 1)
  ) u_r_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rvalid),
      .ready  (rready),
      .payload({rid, rdata, rresp, rlast})
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int     write_lengths     [  $];
  int     write_clients     [  $];
  int     write_beat;
  range_t write_ranges      [IDS] [$];
  int     write_outstanding [IDS];
  int     read_lengths      [IDS] [$];
  int     read_beat         [IDS];

  logic   w_expected_last;
  logic   w_has_address;
  logic   w_strobe_allowed;
  logic   b_expected;
  logic   r_expected;
  logic   r_expected_last;
  logic   ar_overlaps_write;
  logic   aw_in_page;
  logic   ar_in_page;

  function automatic int client_of(input logic [ID_WIDTH-1:0] id);
    return (CLIENT_LSB >= ID_WIDTH) ? 0 : (int'(id) >> CLIENT_LSB);
  endfunction

  function automatic longint burst_last(input logic [ADDR_WIDTH-1:0] addr, input logic [7:0] len);
    return longint'(addr) + (longint'(len) + 1) * BEAT_BYTES - 1;
  endfunction

  // Current-cycle expectations
  always_comb begin
    w_has_address = (write_lengths.size() != 0) || (awvalid && awready);
    w_expected_last = (write_lengths.size() != 0) ? (write_beat == write_lengths[0]) :
        (awlen == 8'd0);
    w_strobe_allowed = (STROBE_CLIENT < 0) || ((write_lengths.size() != 0) ?
        (write_lengths[0] == 0 && write_clients[0] == STROBE_CLIENT) :
        (awlen == 8'd0 && client_of(awid) == STROBE_CLIENT));
    b_expected = write_outstanding[bid] != 0;
    r_expected = read_lengths[rid].size() != 0;
    r_expected_last = r_expected && (read_beat[rid] == read_lengths[rid][0]);
    aw_in_page = (longint'(awaddr) / PAGE_BYTES) == (burst_last(awaddr, awlen) / PAGE_BYTES);
    ar_in_page = (longint'(araddr) / PAGE_BYTES) == (burst_last(araddr, arlen) / PAGE_BYTES);
    ar_overlaps_write = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      foreach (write_ranges[id][entry]) begin
        if ((write_ranges[id][entry].client == client_of(
                arid
            )) && (write_ranges[id][entry].first <= burst_last(
                araddr, arlen
            )) && (write_ranges[id][entry].last >= longint'(araddr)))
          ar_overlaps_write = 1'b1;
      end
    end
  end

  // Queue methods need blocking updates, and the assertions sample before the edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_lengths.delete();
      write_clients.delete();
      write_beat = 0;
      for (int id = 0; id < IDS; id++) begin
        write_ranges[id].delete();
        write_outstanding[id] = 0;
        read_lengths[id].delete();
        read_beat[id] = 0;
      end
    end else begin
      if (awvalid && awready) begin
        write_lengths.push_back(int'(awlen));
        write_clients.push_back(client_of(awid));
        write_ranges[awid].push_back('{client_of(awid), longint'(awaddr), burst_last(awaddr, awlen)
                                     });
        write_outstanding[awid]++;
      end
      if (wvalid && wready) begin
        if (wlast) begin
          void'(write_lengths.pop_front());
          void'(write_clients.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      if (bvalid && bready && (write_outstanding[bid] != 0)) begin
        void'(write_ranges[bid].pop_front());
        write_outstanding[bid]--;
      end
      if (arvalid && arready) begin
        read_lengths[arid].push_back(int'(arlen));
      end
      if (rvalid && rready && (read_lengths[rid].size() != 0)) begin
        if (rlast) begin
          void'(read_lengths[rid].pop_front());
          read_beat[rid] = 0;
        end else begin
          read_beat[rid]++;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Burst rules
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awsize == 3'd5 && awburst == 2'b01)
  else $error("el_axi_chk: write burst not INCR of 32-byte beats in %m");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arsize == 3'd5 && arburst == 2'b01)
  else $error("el_axi_chk: read burst not INCR of 32-byte beats in %m");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_in_page)
  else $error("el_axi_chk: write burst crosses a 4 KiB boundary in %m");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ar_in_page)
  else $error("el_axi_chk: read burst crosses a 4 KiB boundary in %m");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> w_has_address)
  else $error("el_axi_chk: write data ahead of its address in %m");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && w_has_address |-> wlast == w_expected_last)
  else $error("el_axi_chk: WLAST not on beat awlen+1 in %m");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb != '0)
  else $error("el_axi_chk: write beat without a strobe in %m");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb || w_strobe_allowed)
  else $error("el_axi_chk: partial write strobes outside a one-beat write of the flow table in %m");

  // ==========================================================================
  // Response rules
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> b_expected)
  else $error("el_axi_chk: write response without outstanding write in %m");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> r_expected)
  else $error("el_axi_chk: read data without outstanding read in %m");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && r_expected |-> rlast == r_expected_last)
  else $error("el_axi_chk: RLAST not on beat arlen+1 in %m");

  // ==========================================================================
  // Read after own write
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> !ar_overlaps_write)
  else $error("el_axi_chk: read overlaps an unacknowledged write of the same client in %m");

endmodule
