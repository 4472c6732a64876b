// ============================================================================
// el_pbuf_free_chk.sv : packet buffer free list against a cell model
// ============================================================================

module el_pbuf_free_chk #(
    parameter int CELLS         = 2048,
    parameter int CELL_WIDTH    = 11,
    parameter int COUNT_WIDTH   = 12,
    parameter int FILL_BOUND    = 3,
    parameter bit ASSUME_INPUTS = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    // returned cells
    input logic                   egress_valid,
    input logic                   egress_ready,
    input logic [ CELL_WIDTH-1:0] egress_cell,
    input logic                   walk_valid,
    input logic                   walk_ready,
    input logic [ CELL_WIDTH-1:0] walk_cell,
    // spare cells
    input logic                   prs_spare_valid,
    input logic [ CELL_WIDTH-1:0] prs_spare_cell,
    input logic                   prs_spare_take,
    input logic                   rsm_spare_valid,
    input logic [ CELL_WIDTH-1:0] rsm_spare_cell,
    input logic                   rsm_spare_take,
    input logic                   push_accept,
    input logic [COUNT_WIDTH-1:0] free_cells,
    // list state
    input logic [COUNT_WIDTH-1:0] fresh,
    input logic                   ram_read,
    input logic                   ram_write,
    input logic [ CELL_WIDTH-1:0] ram_rd_ptr,
    input logic [ CELL_WIDTH-1:0] ram_wr_ptr,
    input logic [ CELL_WIDTH-1:0] ram_wdata,
    input logic [COUNT_WIDTH-1:0] ram_count
);

  // ==========================================================================
  // Cell model
  // ==========================================================================
  localparam int MODEL_WIDTH = $clog2(CELLS + 1) + 1;
  localparam int STARVE_WIDTH = $clog2(FILL_BOUND + 2);

  logic                    egress_fire;
  logic                    walk_fire;
  logic                    prs_fire;
  logic                    rsm_fire;
  logic [       CELLS-1:0] model_free;
  logic [ MODEL_WIDTH-1:0] model_count;
  logic [  CELL_WIDTH-1:0] shadow         [CELLS];
  logic                    inflight_valid;
  logic [  CELL_WIDTH-1:0] inflight_cell;
  logic [       CELLS-1:0] held_once;
  logic [       CELLS-1:0] held_more;
  logic [STARVE_WIDTH-1:0] prs_starve;
  logic [STARVE_WIDTH-1:0] rsm_starve;

  assign egress_fire = egress_valid && egress_ready;
  assign walk_fire   = walk_valid && walk_ready;
  assign prs_fire    = prs_spare_valid && prs_spare_take;
  assign rsm_fire    = rsm_spare_valid && rsm_spare_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_free     <= '1;
      model_count    <= MODEL_WIDTH'(CELLS);
      inflight_valid <= 1'b0;
      prs_starve     <= '0;
      rsm_starve     <= '0;
    end else begin
      for (int c = 0; c < CELLS; c++) begin
        if ((prs_fire && (int'(prs_spare_cell) == c)) ||
            (rsm_fire && (int'(rsm_spare_cell) == c))) begin
          model_free[c] <= 1'b0;
        end else if ((egress_fire && (int'(egress_cell) == c)) ||
                     (walk_fire && (int'(walk_cell) == c))) begin
          model_free[c] <= 1'b1;
        end
      end
      model_count <= model_count + MODEL_WIDTH'(egress_fire) + MODEL_WIDTH'(walk_fire) -
          MODEL_WIDTH'(prs_fire) - MODEL_WIDTH'(rsm_fire);
      inflight_valid <= ram_read;

      if (!prs_spare_valid && (int'(model_count) >= 2)) begin
        if (prs_starve != '1) prs_starve <= prs_starve + 1'b1;
      end else begin
        prs_starve <= '0;
      end
      if (!rsm_spare_valid && (int'(model_count) >= 2)) begin
        if (rsm_starve != '1) rsm_starve <= rsm_starve + 1'b1;
      end else begin
        rsm_starve <= '0;
      end
    end
  end

  // RAM contents and the cell read out of it
  always_ff @(posedge clk) begin
    if (ram_write) shadow[ram_wr_ptr] <= ram_wdata;
    if (ram_read) inflight_cell <= shadow[ram_rd_ptr];
  end

  // ==========================================================================
  // Cells held by the list
  // ==========================================================================
  always_comb begin
    held_once = '0;
    held_more = '0;
    for (int c = 0; c < CELLS; c++) begin
      if (c >= int'(fresh)) held_once[c] = 1'b1;
    end
    for (int k = 0; k < CELLS; k++) begin
      if (k < int'(ram_count)) begin
        held_more[shadow[(int'(ram_rd_ptr)+k)%CELLS]] =
            held_more[shadow[(int'(ram_rd_ptr)+k)%CELLS]] ||
            held_once[shadow[(int'(ram_rd_ptr)+k)%CELLS]];
        held_once[shadow[(int'(ram_rd_ptr)+k)%CELLS]] = 1'b1;
      end
    end
    if (inflight_valid) begin
      held_more[inflight_cell] = held_more[inflight_cell] || held_once[inflight_cell];
      held_once[inflight_cell] = 1'b1;
    end
    if (prs_spare_valid) begin
      held_more[prs_spare_cell] = held_more[prs_spare_cell] || held_once[prs_spare_cell];
      held_once[prs_spare_cell] = 1'b1;
    end
    if (rsm_spare_valid) begin
      held_more[rsm_spare_cell] = held_more[rsm_spare_cell] || held_once[rsm_spare_cell];
      held_once[rsm_spare_cell] = 1'b1;
    end
  end

  // ==========================================================================
  // Rules of the surrounding unit
  // ==========================================================================
  // Only allocated cells return, and a spare is taken only while shown
  if (ASSUME_INPUTS) begin : g_assume
    assume property (@(posedge clk) disable iff (!rst_n) !egress_valid || !model_free[egress_cell]);
    assume property (@(posedge clk) disable iff (!rst_n) !walk_valid || !model_free[walk_cell]);
    assume property (@(posedge clk) disable iff (!rst_n)
        !(egress_valid && walk_valid) || (egress_cell != walk_cell));
    assume property (@(posedge clk) disable iff (!rst_n) !prs_spare_take || prs_spare_valid);
    assume property (@(posedge clk) disable iff (!rst_n) !rsm_spare_take || rsm_spare_valid);
  end else begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) !egress_valid || !model_free[egress_cell])
    else $error("el_pbuf_free_chk: egress returns free cell %0d", egress_cell);
    assert property (@(posedge clk) disable iff (!rst_n) !walk_valid || !model_free[walk_cell])
    else $error("el_pbuf_free_chk: drop walker returns free cell %0d", walk_cell);
    assert property (@(posedge clk) disable iff (!rst_n)
        !(egress_valid && walk_valid) || (egress_cell != walk_cell))
    else $error("el_pbuf_free_chk: egress and drop walker return cell %0d together", walk_cell);
    assert property (@(posedge clk) disable iff (!rst_n) !prs_spare_take || prs_spare_valid)
    else $error("el_pbuf_free_chk: ingress takes a spare that is not shown");
    assert property (@(posedge clk) disable iff (!rst_n) !rsm_spare_take || rsm_spare_valid)
    else $error("el_pbuf_free_chk: re-injection takes a spare that is not shown");
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // No cell handed out twice
  assert property (@(posedge clk) disable iff (!rst_n)
      !prs_spare_valid || model_free[prs_spare_cell])
  else $error("el_pbuf_free_chk: ingress spare %0d is allocated", prs_spare_cell);

  assert property (@(posedge clk) disable iff (!rst_n)
      !rsm_spare_valid || model_free[rsm_spare_cell])
  else $error("el_pbuf_free_chk: re-injection spare %0d is allocated", rsm_spare_cell);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(prs_spare_valid && rsm_spare_valid) || (prs_spare_cell != rsm_spare_cell))
  else $error("el_pbuf_free_chk: both spares show cell %0d", prs_spare_cell);

  // One return accepted per cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      !(egress_fire && walk_fire) && (push_accept == (egress_fire || walk_fire)))
  else $error("el_pbuf_free_chk: return handshakes disagree with push_accept");

  // Pool size
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_cells) == int'(model_count))
  else $error("el_pbuf_free_chk: free_cells %0d, model %0d", free_cells, model_count);

  // Every free cell held exactly once, no allocated cell held
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_more == '0) && (held_once == model_free))
  else $error("el_pbuf_free_chk: free cells lost or held twice");

  // Empty spare refilled while another cell is free
  assert property (@(posedge clk) disable iff (!rst_n) int'(prs_starve) <= FILL_BOUND)
  else $error("el_pbuf_free_chk: ingress spare empty for more than %0d cycles", FILL_BOUND);

  assert property (@(posedge clk) disable iff (!rst_n) int'(rsm_starve) <= FILL_BOUND)
  else $error("el_pbuf_free_chk: re-injection spare empty for more than %0d cycles", FILL_BOUND);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  cover property (@(posedge clk) disable iff (!rst_n) prs_fire && rsm_fire);

  cover property (@(posedge clk) disable iff (!rst_n)
      (int'(fresh) == CELLS) && (ram_count == '0) && egress_fire && !prs_spare_valid);

  cover property (@(posedge clk) disable iff (!rst_n) int'(ram_count) == CELLS);

endmodule
