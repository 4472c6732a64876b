// ============================================================================
// el_pbuf_free_formal.sv : proof harness for the el_pbuf free list
// ============================================================================

module el_pbuf_free_formal #(
    parameter int CELLS       = 4,
    parameter int CELL_WIDTH  = $clog2(CELLS),
    parameter int COUNT_WIDTH = $clog2(CELLS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  egress_valid,
    input logic [CELL_WIDTH-1:0] egress_cell,
    input logic                  walk_valid,
    input logic [CELL_WIDTH-1:0] walk_cell,
    input logic                  prs_spare_take,
    input logic                  rsm_spare_take
);

  logic                   egress_ready;
  logic                   walk_ready;
  logic                   prs_spare_valid;
  logic [ CELL_WIDTH-1:0] prs_spare_cell;
  logic                   rsm_spare_valid;
  logic [ CELL_WIDTH-1:0] rsm_spare_cell;
  logic                   push_accept;
  logic [COUNT_WIDTH-1:0] free_cells;

  // Reset in the first cycle
  logic                   formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  el_pbuf_free #(
      .CELLS  (CELLS),
      .CELL_W (CELL_WIDTH),
      .COUNT_W(COUNT_WIDTH)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .egress_valid   (egress_valid),
      .egress_ready   (egress_ready),
      .egress_cell    (egress_cell),
      .walk_valid     (walk_valid),
      .walk_ready     (walk_ready),
      .walk_cell      (walk_cell),
      .prs_spare_valid(prs_spare_valid),
      .prs_spare_cell (prs_spare_cell),
      .prs_spare_take (prs_spare_take),
      .rsm_spare_valid(rsm_spare_valid),
      .rsm_spare_cell (rsm_spare_cell),
      .rsm_spare_take (rsm_spare_take),
      .push_accept    (push_accept),
      .free_cells     (free_cells)
  );

  el_pbuf_free_chk #(
      .CELLS        (CELLS),
      .CELL_WIDTH   (CELL_WIDTH),
      .COUNT_WIDTH  (COUNT_WIDTH),
      .ASSUME_INPUTS(1'b1)
  ) u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .egress_valid   (egress_valid),
      .egress_ready   (egress_ready),
      .egress_cell    (egress_cell),
      .walk_valid     (walk_valid),
      .walk_ready     (walk_ready),
      .walk_cell      (walk_cell),
      .prs_spare_valid(prs_spare_valid),
      .prs_spare_cell (prs_spare_cell),
      .prs_spare_take (prs_spare_take),
      .rsm_spare_valid(rsm_spare_valid),
      .rsm_spare_cell (rsm_spare_cell),
      .rsm_spare_take (rsm_spare_take),
      .push_accept    (push_accept),
      .free_cells     (free_cells),
      .fresh          (u_dut.free_fresh),
      .ram_read       (u_dut.free_from_ram),
      .ram_write      (u_dut.free_write),
      .ram_rd_ptr     (u_dut.free_rd_ptr),
      .ram_wr_ptr     (u_dut.free_wr_ptr),
      .ram_wdata      (u_dut.free_push_cell),
      .ram_count      (u_dut.free_ram_count)
  );

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  // The RAM queue holds the checker's copy of each word, and the pointers,
  // counts and read stage agree with the cells held.
  logic [CELL_WIDTH-1:0] window_index[CELLS];

  for (genvar k = 0; k < CELLS; k++) begin : g_window
    logic [CELL_WIDTH-1:0] ram_word;
    logic [CELL_WIDTH-1:0] shadow_word;

    assign window_index[k] = CELL_WIDTH'(u_dut.free_rd_ptr + k);
    assign ram_word        = u_dut.u_ram.g_flop.ram_memory[window_index[k]];
    assign shadow_word     = u_chk.shadow[window_index[k]];

    assert property (@(posedge clk) disable iff (!rst_n)
        (k >= int'(u_dut.free_ram_count)) || (ram_word == shadow_word));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.free_wr_ptr == CELL_WIDTH'(u_dut.free_rd_ptr + u_dut.free_ram_count));
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_dut.free_ram_count) <= CELLS);
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_dut.free_fresh) <= CELLS);
  assert property (@(posedge clk) disable iff (!rst_n) u_chk.inflight_valid == u_dut.free_read_s1);
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.free_read_s1 || (u_dut.free_ram_rdata == u_chk.inflight_cell));
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_chk.model_count) == $countones(
      u_chk.model_free
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(u_dut.free_count) == CELLS - int'(u_dut.free_fresh) + int'(u_dut.free_ram_count) +
      int'(u_dut.free_read_s1) + int'(u_dut.free_prs_valid) + int'(u_dut.free_rsm_valid));

endmodule
