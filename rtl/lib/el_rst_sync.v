// ============================================================================
// el_rst_sync.v : two-flop reset synchronizer
// ============================================================================

module el_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg rst_sync_meta;
  reg rst_sync_out;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_sync_meta <= 1'b0;
      rst_sync_out  <= 1'b0;
    end else begin
      rst_sync_meta <= 1'b1;
      rst_sync_out  <= rst_sync_meta;
    end
  end

  assign rst_n_out = rst_sync_out;

endmodule
