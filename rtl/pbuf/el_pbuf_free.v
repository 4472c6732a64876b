// ============================================================================
// el_pbuf_free.v : free cell list with two spare outputs
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_free #(
    parameter integer CELLS   = EL_CELLS,
    parameter integer CELL_W  = EL_CELL_W,
    parameter integer COUNT_W = EL_PBUF_COUNT_W
) (
    input  wire               clk,
    input  wire               rst_n,
    // returned cells
    input  wire               egress_valid,
    output wire               egress_ready,
    input  wire [ CELL_W-1:0] egress_cell,
    input  wire               walk_valid,
    output wire               walk_ready,
    input  wire [ CELL_W-1:0] walk_cell,
    // spare cells for the writers
    output wire               prs_spare_valid,
    output wire [ CELL_W-1:0] prs_spare_cell,
    input  wire               prs_spare_take,
    output wire               rsm_spare_valid,
    output wire [ CELL_W-1:0] rsm_spare_cell,
    input  wire               rsm_spare_take,
    // pool size
    output wire               push_accept,
    output wire [COUNT_W-1:0] free_cells
);

  // ==========================================================================
  // State
  // ==========================================================================
  localparam [COUNT_W-1:0] ALL_CELLS = CELLS[COUNT_W-1:0];

  reg [COUNT_W-1:0] free_fresh;
  reg [CELL_W-1:0] free_rd_ptr;
  reg [CELL_W-1:0] free_wr_ptr;
  reg [COUNT_W-1:0] free_ram_count;
  reg free_read_s1;
  reg free_read_rsm_s1;
  reg free_prs_valid;
  reg [CELL_W-1:0] free_prs_cell;
  reg free_rsm_valid;
  reg [CELL_W-1:0] free_rsm_cell;
  reg free_turn_rsm;
  reg [COUNT_W-1:0] free_count;
  wire [CELL_W-1:0] free_ram_rdata;

  // ==========================================================================
  // Fill choice
  // ==========================================================================
  wire free_prs_need = !free_prs_valid && !(free_read_s1 && !free_read_rsm_s1);
  wire free_rsm_need = !free_rsm_valid && !(free_read_s1 && free_read_rsm_s1);
  wire free_fill = free_prs_need || free_rsm_need;
  wire free_fill_rsm = free_rsm_need && (!free_prs_need || free_turn_rsm);
  wire free_fresh_left = (free_fresh != ALL_CELLS);
  wire free_ram_left = (free_ram_count != {COUNT_W{1'b0}});

  wire free_push_valid = egress_valid || walk_valid;
  wire [CELL_W-1:0] free_push_cell = egress_valid ? egress_cell : walk_cell;

  wire free_from_fresh = free_fill && free_fresh_left;
  wire free_from_ram = free_fill && !free_fresh_left && free_ram_left;
  wire free_bypass = free_fill && !free_fresh_left && !free_ram_left && free_push_valid;
  wire free_write = free_push_valid && !free_from_ram && !free_bypass;
  wire free_push_done = free_write || free_bypass;

  wire free_fill_now = free_from_fresh || free_bypass;
  wire [CELL_W-1:0] free_fill_cell = free_from_fresh ? free_fresh[CELL_W-1:0] : free_push_cell;

  // ==========================================================================
  // Cell store
  // ==========================================================================
  el_ram_sp #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS)
  ) u_ram (
      .clk  (clk),
      .en   (free_from_ram || free_write),
      .we   (free_write),
      .addr (free_write ? free_wr_ptr : free_rd_ptr),
      .wdata(free_push_cell),
      .rdata(free_ram_rdata)
  );

  // ==========================================================================
  // Pointers and spares
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_fresh       <= {COUNT_W{1'b0}};
      free_rd_ptr      <= {CELL_W{1'b0}};
      free_wr_ptr      <= {CELL_W{1'b0}};
      free_ram_count   <= {COUNT_W{1'b0}};
      free_read_s1     <= 1'b0;
      free_read_rsm_s1 <= 1'b0;
      free_prs_valid   <= 1'b0;
      free_prs_cell    <= {CELL_W{1'b0}};
      free_rsm_valid   <= 1'b0;
      free_rsm_cell    <= {CELL_W{1'b0}};
      free_turn_rsm    <= 1'b0;
      free_count       <= ALL_CELLS;
    end else begin
      if (free_from_fresh) begin
        free_fresh <= free_fresh + 1'b1;
      end
      if (free_from_ram) begin
        free_rd_ptr <= free_rd_ptr + 1'b1;
      end
      if (free_write) begin
        free_wr_ptr <= free_wr_ptr + 1'b1;
      end
      if (free_write && !free_from_ram) begin
        free_ram_count <= free_ram_count + 1'b1;
      end else if (!free_write && free_from_ram) begin
        free_ram_count <= free_ram_count - 1'b1;
      end

      free_read_s1     <= free_from_ram;
      free_read_rsm_s1 <= free_fill_rsm;
      if (free_fill) begin
        free_turn_rsm <= !free_fill_rsm;
      end

      // Ingress spare
      if (free_read_s1 && !free_read_rsm_s1) begin
        free_prs_valid <= 1'b1;
        free_prs_cell  <= free_ram_rdata;
      end else if (free_fill_now && !free_fill_rsm) begin
        free_prs_valid <= 1'b1;
        free_prs_cell  <= free_fill_cell;
      end else if (prs_spare_take) begin
        free_prs_valid <= 1'b0;
      end

      // Re-injection spare
      if (free_read_s1 && free_read_rsm_s1) begin
        free_rsm_valid <= 1'b1;
        free_rsm_cell  <= free_ram_rdata;
      end else if (free_fill_now && free_fill_rsm) begin
        free_rsm_valid <= 1'b1;
        free_rsm_cell  <= free_fill_cell;
      end else if (rsm_spare_take) begin
        free_rsm_valid <= 1'b0;
      end

      free_count <= free_count + {{(COUNT_W - 1) {1'b0}}, free_push_done}
          - {{(COUNT_W - 1) {1'b0}}, prs_spare_take}
          - {{(COUNT_W - 1) {1'b0}}, rsm_spare_take};
    end
  end

  assign egress_ready    = free_push_done;
  assign walk_ready      = free_push_done && !egress_valid;
  assign prs_spare_valid = free_prs_valid;
  assign prs_spare_cell  = free_prs_cell;
  assign rsm_spare_valid = free_rsm_valid;
  assign rsm_spare_cell  = free_rsm_cell;
  assign push_accept     = free_push_done;
  assign free_cells      = free_count;

endmodule
