// ============================================================================
// el_dfa_merge.v : round-robin merge into a registered output
// ============================================================================

module el_dfa_merge #(
    parameter integer N     = 4,
    parameter integer WIDTH = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                        N-1:0] in_valid,
    input  wire [                  N*WIDTH-1:0] in_data,
    output wire [                        N-1:0] in_take,
    output wire                                 out_valid,
    input  wire                                 out_ready,
    output wire [                    WIDTH-1:0] out_data,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] out_source
);

  localparam integer SOURCE_W = (N > 1) ? $clog2(N) : 1;

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  reg                 merge_valid;
  reg  [   WIDTH-1:0] merge_data;
  reg  [SOURCE_W-1:0] merge_source;

  wire                merge_load = !merge_valid || out_ready;
  wire [       N-1:0] merge_grant;

  el_rr_arb #(
      .N(N)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (in_valid),
      .grant (merge_grant),
      .accept(merge_load)
  );

  // ==========================================================================
  // Winner select
  // ==========================================================================
  reg     [   WIDTH-1:0] merge_pick_data;
  reg     [SOURCE_W-1:0] merge_pick_source;
  integer                merge_index;

  always @(*) begin
    merge_pick_data   = {WIDTH{1'b0}};
    merge_pick_source = {SOURCE_W{1'b0}};
    for (merge_index = 0; merge_index < N; merge_index = merge_index + 1) begin
      if (merge_grant[merge_index]) begin
        merge_pick_data   = merge_pick_data | in_data[merge_index*WIDTH+:WIDTH];
        merge_pick_source = merge_pick_source | merge_index[SOURCE_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
    end else if (merge_load) begin
      merge_valid <= |in_valid;
    end
  end

  always @(posedge clk) begin
    if (merge_load && (|in_valid)) begin
      merge_data   <= merge_pick_data;
      merge_source <= merge_pick_source;
    end
  end

  assign in_take    = merge_load ? merge_grant : {N{1'b0}};
  assign out_valid  = merge_valid;
  assign out_data   = merge_data;
  assign out_source = merge_source;

endmodule
