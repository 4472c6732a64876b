// ============================================================================
// tb_el_evq_reset.v : el_evq netlist leaves reset with known controls
// ============================================================================

`timescale 1ns / 1ps

module tb_el_evq_reset;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam integer RESET_CYCLES = 4;
  localparam integer IDLE_CYCLES = 8;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  reg             clk;
  reg             rst_n;
  reg     [  4:0] src_valid;
  wire    [  4:0] src_ready;
  wire            axi_awvalid;
  wire    [  4:0] axi_awtag;
  wire    [ 39:0] axi_awaddr;
  wire    [  7:0] axi_awlen;
  wire            axi_wvalid;
  wire    [255:0] axi_wdata;
  wire            axi_wlast;
  wire            axi_bready;
  wire    [ 19:0] ring_head;
  wire            irq_set;
  wire    [  1:0] cnt_inc;
  wire            idle;
  integer         cycle;
  integer         errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Inputs other than the valids and reset are constants, so only the
  // flops start unknown
  el_evq dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .act_valid         (src_valid[0]),
      .act_ready         (src_ready[0]),
      .act_event         (256'd0),
      .tcp_valid         (src_valid[1]),
      .tcp_ready         (src_ready[1]),
      .tcp_event         (256'd0),
      .ftbl_valid        (src_valid[2]),
      .ftbl_ready        (src_ready[2]),
      .ftbl_event        (256'd0),
      .rsm_valid         (src_valid[3]),
      .rsm_ready         (src_ready[3]),
      .rsm_event         (256'd0),
      .csr_valid         (src_valid[4]),
      .csr_ready         (src_ready[4]),
      .csr_event         (256'd0),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (1'b1),
      .axi_awtag         (axi_awtag),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (1'b1),
      .axi_wdata         (axi_wdata),
      .axi_wlast         (axi_wlast),
      .axi_bvalid        (1'b0),
      .axi_bready        (axi_bready),
      .axi_btag          (5'd0),
      .axi_bresp         (2'd0),
      .cfg_ring_base     (40'h12_3456_7000),
      .cfg_ring_size_log2(5'd4),
      .cfg_ring_tail     (20'd0),
      .cfg_irq_threshold (20'd6),
      .cfg_irq_holdoff   (16'd3),
      .tick              (1'b0),
      .now               (32'd0),
      .ring_head         (ring_head),
      .irq_set           (irq_set),
      .cnt_inc           (cnt_inc),
      .idle              (idle)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  wire [32:0] controls = {
    src_ready, axi_awvalid, axi_wvalid, axi_wlast, axi_bready, ring_head, irq_set, cnt_inc, idle
  };

  task check_known;
    input [8*16-1:0] phase;
    begin
      if (^controls === 1'bx) begin
        $display("FAIL tb_el_evq_reset: unknown control output %s, cycle %0d: %b", phase, cycle,
                 controls);
        errors = errors + 1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    errors    = 0;
    rst_n     = 1'b0;
    src_valid = 5'd0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("in reset");
    end
    rst_n = 1'b1;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (idle !== 1'b1 || ring_head !== 20'd0 || axi_awvalid !== 1'b0) begin
      $display("FAIL tb_el_evq_reset: not idle at head 0 after reset");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS tb_el_evq_reset: %0d control bits known in and after reset", 33);
      $finish;
    end
    $fatal(1);
  end

endmodule
