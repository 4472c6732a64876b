// ============================================================================
// el_fifo_sram.v : RAM-backed FIFO with registered show-ahead output
// ============================================================================

`include "el_defs.vh"

module el_fifo_sram #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer POINTER_WIDTH = $clog2(DEPTH);
  localparam integer COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam integer STAGE_COUNT_WIDTH = $clog2(EL_FIFO_SRAM_STAGES + 1);
  localparam integer DEPTH_LAST = DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] POINTER_LAST = DEPTH_LAST[POINTER_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_FULL = DEPTH[COUNT_WIDTH-1:0];
  localparam [STAGE_COUNT_WIDTH-1:0] STAGE_LIMIT = EL_FIFO_SRAM_STAGES[STAGE_COUNT_WIDTH-1:0];

  // ==========================================================================
  // State
  // ==========================================================================
  reg [POINTER_WIDTH-1:0] fifo_write_index;
  reg [POINTER_WIDTH-1:0] fifo_read_index;
  reg [COUNT_WIDTH-1:0] fifo_ram_count;
  reg [COUNT_WIDTH-1:0] fifo_count;
  reg fifo_in_ready;
  reg fifo_read_s1;

  wire [STAGE_COUNT_WIDTH-1:0] fifo_stage_count;
  wire [WIDTH-1:0] fifo_ram_rdata;

  // ==========================================================================
  // Control
  // ==========================================================================
  // A read is issued only when the output stage has room for it and for the
  // read still in flight, so the stage never refuses RAM data.
  wire fifo_push = in_valid && fifo_in_ready;
  wire fifo_pop = out_valid && out_ready;
  wire fifo_stage_room = ({1'b0, fifo_stage_count} + {{STAGE_COUNT_WIDTH{1'b0}}, fifo_read_s1}) <
      {1'b0, STAGE_LIMIT};
  wire fifo_read = (fifo_ram_count != {COUNT_WIDTH{1'b0}}) && fifo_stage_room;

  wire [COUNT_WIDTH-1:0] fifo_count_next =
      fifo_count + {{(COUNT_WIDTH - 1) {1'b0}}, fifo_push} - {{(COUNT_WIDTH - 1) {1'b0}}, fifo_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_index <= {POINTER_WIDTH{1'b0}};
      fifo_read_index  <= {POINTER_WIDTH{1'b0}};
      fifo_ram_count   <= {COUNT_WIDTH{1'b0}};
      fifo_count       <= {COUNT_WIDTH{1'b0}};
      fifo_in_ready    <= 1'b0;
      fifo_read_s1     <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_write_index <= (fifo_write_index == POINTER_LAST) ?
            {POINTER_WIDTH{1'b0}} : fifo_write_index + 1'b1;
      end

      if (fifo_read) begin
        fifo_read_index <= (fifo_read_index == POINTER_LAST) ?
            {POINTER_WIDTH{1'b0}} : fifo_read_index + 1'b1;
      end

      if (fifo_push && !fifo_read) begin
        fifo_ram_count <= fifo_ram_count + 1'b1;
      end else if (!fifo_push && fifo_read) begin
        fifo_ram_count <= fifo_ram_count - 1'b1;
      end

      fifo_count    <= fifo_count_next;
      fifo_in_ready <= (fifo_count_next != COUNT_FULL);
      fifo_read_s1  <= fifo_read;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  el_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .re   (fifo_read),
      .raddr(fifo_read_index),
      .rdata(fifo_ram_rdata),
      .we   (fifo_push),
      .waddr(fifo_write_index),
      .wdata(in_data)
  );

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // Room is reserved at read issue
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(EL_FIFO_SRAM_STAGES)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_read_s1),
      .in_ready (fifo_stage_in_ready),
      .in_data  (fifo_ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (fifo_stage_count)
  );

  assign in_ready = fifo_in_ready;
  assign count    = fifo_count;

endmodule
