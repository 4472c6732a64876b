// ============================================================================
// el_fifo_order_chk.sv : FIFO contents against a reference queue
// ============================================================================

module el_fifo_order_chk #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 2,
    parameter int COUNT_WIDTH = 2,
    parameter bit EAGER_HEAD  = 1,
    parameter int HEAD_BOUND  = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  localparam int MODEL_WIDTH = $clog2(DEPTH + 2);
  localparam int HIDDEN_WIDTH = 4;

  logic [       DEPTH-1:0][WIDTH-1:0] model_data;
  logic [ MODEL_WIDTH-1:0]            model_count;
  logic [ MODEL_WIDTH-1:0]            model_push_index;
  logic                               model_run;
  logic [HIDDEN_WIDTH-1:0]            model_hidden;
  logic                               push;
  logic                               pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign model_push_index = model_count - MODEL_WIDTH'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count  <= '0;
      model_run    <= 1'b0;
      model_hidden <= '0;
    end else begin
      model_count <= model_count + MODEL_WIDTH'(push) - MODEL_WIDTH'(pop);
      model_run   <= 1'b1;
      if ((model_count != '0) && !out_valid) begin
        if (model_hidden != '1) model_hidden <= model_hidden + 1'b1;
      end else begin
        model_hidden <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) model_data[i] <= model_data[i+1];
    end
    if (push && (int'(model_push_index) < DEPTH)) model_data[model_push_index] <= in_data;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // No push beyond depth
  assert property (@(posedge clk) disable iff (!rst_n) !push || (int'(model_count) < DEPTH))
  else $error("el_fifo_order_chk: push accepted while full in %m");

  // Head word in order
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || ((model_count != '0) && (out_data == model_data[0])))
  else $error("el_fifo_order_chk: head word lost, duplicated or out of order in %m");

  // Count matches
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == int'(model_count))
  else $error("el_fifo_order_chk: count differs from the words held in %m");

  // Space shown
  assert property (@(posedge clk) disable iff (!rst_n)
      !model_run || (in_ready == (int'(model_count) < DEPTH)))
  else $error("el_fifo_order_chk: in_ready does not follow the free space in %m");

  // Head shown within bound
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_count == '0) || out_valid || (!EAGER_HEAD && (int'(model_hidden) < HEAD_BOUND)))
  else $error("el_fifo_order_chk: stored word not shown at the output in %m");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  cover property (@(posedge clk) disable iff (!rst_n) int'(model_count) == DEPTH);

  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule
