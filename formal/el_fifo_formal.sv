// ============================================================================
// el_fifo_formal.sv : proof harness for el_fifo and el_fifo_sram
// ============================================================================

module el_fifo_formal #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 4,
    parameter bit SRAM  = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   in_ready;
  logic                   out_valid;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  // Reset in the first cycle
  logic                   formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  if (SRAM) begin : g_sram
    el_fifo_sram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_flop
    el_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  el_fifo_order_chk #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH),
      .EAGER_HEAD (!SRAM),
      .HEAD_BOUND (3)
  ) u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
