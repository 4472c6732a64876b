// ============================================================================
// tb_el_fifo_lane.sv : one FIFO instance with driver and model
// ============================================================================

module tb_el_fifo_lane
  import el_lib_tb_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter int SEED  = 1,
    parameter bit SRAM  = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   valid_percent,
    input  int   ready_percent,
    output int   pop_total
);

  logic                       in_valid;
  logic                       in_ready;
  logic [          WIDTH-1:0] in_data;
  logic                       out_valid;
  logic                       out_ready;
  logic [          WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  generate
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
  endgenerate

  logic        [WIDTH-1:0] model         [$];
  // Read through a ref argument, which lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned             state;
  /* verilator lint_on UNUSEDSIGNAL */
  bit                      first_cycle;
  int                      hidden_cycles;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'(next_random(state));
    end
    return value;
  endfunction

  initial begin
    state     = SEED;
    pop_total = 0;
    in_valid  = 1'b1;
    in_data   = '0;
    out_ready = 1'b0;
  end

  // Closed in reset
  always @(posedge clk) begin
    if (!rst_n && (in_ready || out_valid))
      $fatal(1, "FAIL fifo %0d: handshake open in reset", DEPTH);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      first_cycle <= 1'b1;
      hidden_cycles <= 0;
      in_valid <= 1'b1;
      in_data <= random_data();
    end else begin
      // Flags against the model
      if (int'(count) != model.size())
        $fatal(1, "FAIL fifo %0d: count %0d model %0d", DEPTH, count, model.size());
      if (out_valid && (model.size() == 0))
        $fatal(1, "FAIL fifo %0d: out_valid while empty", DEPTH);
      if (!SRAM && !out_valid && (model.size() != 0))
        $fatal(1, "FAIL fifo %0d: out_valid low with %0d stored", DEPTH, model.size());

      // RAM read latency bound
      hidden_cycles <= (!out_valid && (model.size() != 0)) ? hidden_cycles + 1 : 0;
      if (hidden_cycles > 3)
        $fatal(1, "FAIL fifo %0d: head hidden for %0d cycles", DEPTH, hidden_cycles);
      if (!first_cycle && (in_ready != (model.size() < DEPTH)))
        $fatal(1, "FAIL fifo %0d: in_ready %0b model %0d", DEPTH, in_ready, model.size());
      if (first_cycle && in_ready) $fatal(1, "FAIL fifo %0d: ready in first cycle", DEPTH);
      first_cycle <= 1'b0;

      // Transfers
      if (out_valid && out_ready) begin
        if (out_data != model[0])
          $fatal(1, "FAIL fifo %0d: data %h expected %h", DEPTH, out_data, model[0]);
        void'(model.pop_front());
        pop_total <= pop_total + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      // Drive
      if (!in_valid || in_ready) begin
        in_valid <= chance(state, valid_percent);
        in_data  <= random_data();
      end
      out_ready <= chance(state, ready_percent);
    end
  end

endmodule
