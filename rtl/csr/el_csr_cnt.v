// ============================================================================
// el_csr_cnt.v : 64-bit statistics counters with read snapshot
// ============================================================================

module el_csr_cnt #(
    parameter integer COUNTERS = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [ COUNTERS*2-1:0] add,
    input  wire [COUNTERS*16-1:0] add_wide,
    input  wire [   COUNTERS-1:0] wide_sel,
    input  wire                   rd_valid,
    input  wire [            4:0] rd_index,
    input  wire                   rd_high,
    output reg  [           31:0] rd_data
);

  // ==========================================================================
  // Counter halves
  // ==========================================================================
  // The high half takes the carry one cycle late to keep the adders at 32
  // bits. A snapshot adds the carry still in flight.
  reg [        31:0] cnt_low      [0:COUNTERS-1];
  reg [        31:0] cnt_high     [0:COUNTERS-1];
  reg [COUNTERS-1:0] cnt_carry;
  reg [        31:0] cnt_snapshot;

  genvar gi;
  generate
    for (gi = 0; gi < COUNTERS; gi = gi + 1) begin : g_counter
      wire [15:0] cnt_step = wide_sel[gi] ? add_wide[gi*16+:16] : {14'd0, add[gi*2+:2]};
      wire [32:0] cnt_sum = {1'b0, cnt_low[gi]} + {17'd0, cnt_step};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_low[gi]   <= 32'd0;
          cnt_high[gi]  <= 32'd0;
          cnt_carry[gi] <= 1'b0;
        end else begin
          cnt_low[gi]   <= cnt_sum[31:0];
          cnt_carry[gi] <= cnt_sum[32];
          if (cnt_carry[gi]) cnt_high[gi] <= cnt_high[gi] + 1'b1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Read port
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_snapshot <= 32'd0;
      rd_data      <= 32'd0;
    end else if (rd_valid) begin
      if (rd_high) begin
        rd_data <= cnt_snapshot;
      end else begin
        rd_data      <= cnt_low[rd_index];
        cnt_snapshot <= cnt_high[rd_index] + {31'd0, cnt_carry[rd_index]};
      end
    end
  end

endmodule
