// ============================================================================
// el_fifo.v : flop FIFO with registered outputs
// ============================================================================

module el_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2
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
  localparam integer BODY_DEPTH = DEPTH - 1;
  localparam integer POINTER_WIDTH = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;
  localparam integer COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam integer BODY_COUNT_WIDTH = $clog2(BODY_DEPTH + 1);
  localparam integer BODY_LAST = BODY_DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] POINTER_LAST = BODY_LAST[POINTER_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_FULL = DEPTH[COUNT_WIDTH-1:0];
  localparam [BODY_COUNT_WIDTH-1:0] BODY_COUNT_ONE = 1;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [WIDTH-1:0] fifo_body[0:BODY_DEPTH-1];
  reg [POINTER_WIDTH-1:0] fifo_write_index;
  reg [POINTER_WIDTH-1:0] fifo_read_index;
  reg [BODY_COUNT_WIDTH-1:0] fifo_body_count;
  reg [COUNT_WIDTH-1:0] fifo_count;
  reg fifo_in_ready;
  reg fifo_out_valid;
  reg [WIDTH-1:0] fifo_out_data;

  // ==========================================================================
  // Control
  // ==========================================================================
  wire fifo_push = in_valid && fifo_in_ready;
  wire fifo_pop = fifo_out_valid && out_ready;
  wire fifo_head_free = !fifo_out_valid || fifo_pop;
  wire fifo_body_empty = (fifo_body_count == {BODY_COUNT_WIDTH{1'b0}});
  wire fifo_head_from_body = fifo_head_free && !fifo_body_empty;
  wire fifo_head_from_input = fifo_head_free && fifo_body_empty && fifo_push;
  wire fifo_body_write = fifo_push && !fifo_head_from_input;

  wire [     COUNT_WIDTH-1:0] fifo_count_next =
      fifo_count + {{(COUNT_WIDTH - 1) {1'b0}}, fifo_push} - {{(COUNT_WIDTH - 1) {1'b0}}, fifo_pop};

  // ==========================================================================
  // Counters and flags
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_index <= {POINTER_WIDTH{1'b0}};
      fifo_read_index  <= {POINTER_WIDTH{1'b0}};
      fifo_body_count  <= {BODY_COUNT_WIDTH{1'b0}};
      fifo_count       <= {COUNT_WIDTH{1'b0}};
      fifo_in_ready    <= 1'b0;
      fifo_out_valid   <= 1'b0;
    end else begin
      if (fifo_body_write) begin
        fifo_write_index <= (fifo_write_index == POINTER_LAST) ?
            {POINTER_WIDTH{1'b0}} : fifo_write_index + 1'b1;
      end

      if (fifo_head_from_body) begin
        fifo_read_index <= (fifo_read_index == POINTER_LAST) ?
            {POINTER_WIDTH{1'b0}} : fifo_read_index + 1'b1;
      end

      if (fifo_body_write && !fifo_head_from_body) begin
        fifo_body_count <= fifo_body_count + BODY_COUNT_ONE;
      end else if (!fifo_body_write && fifo_head_from_body) begin
        fifo_body_count <= fifo_body_count - BODY_COUNT_ONE;
      end

      fifo_count    <= fifo_count_next;
      fifo_in_ready <= (fifo_count_next != COUNT_FULL);

      if (fifo_head_free) begin
        fifo_out_valid <= fifo_head_from_body || fifo_head_from_input;
      end
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  always @(posedge clk) begin
    if (fifo_body_write) begin
      fifo_body[fifo_write_index] <= in_data;
    end

    if (fifo_head_from_body) begin
      fifo_out_data <= fifo_body[fifo_read_index];
    end else if (fifo_head_from_input) begin
      fifo_out_data <= in_data;
    end
  end

  assign in_ready  = fifo_in_ready;
  assign out_valid = fifo_out_valid;
  assign out_data  = fifo_out_data;
  assign count     = fifo_count;

endmodule
