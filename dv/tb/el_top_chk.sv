// ============================================================================
// el_top_chk.sv : port protocol and reset checks of el_top
// ============================================================================

module el_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [127:0] m_axis_tdata,
    input logic [ 15:0] m_axis_tkeep,
    input logic         m_axis_tlast,
    input logic [  4:0] m_axis_tuser,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_bready,
    input logic         m_axi_rready,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pready,
    input logic         irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid && !m_axi_awvalid &&
                   !m_axi_wvalid && !m_axi_arvalid)
  else $error("port active while rst_n is low");

  outputs_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready,
       m_axi_rready, apb_pready, irq}
  ))
  else $error("control output unknown");

  apb_reset_ready :
  assert property (@(posedge clk) !rst_n && apb_psel && apb_penable |-> apb_pready)
  else $error("APB transfer not completed during reset");

  // ==========================================================================
  // Egress stream
  // ==========================================================================

  egress_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
                   m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ))
  else $error("m_axis beat changed while stalled");

  egress_user :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !m_axis_tuser[4])
  else $error("m_axis error bit set on a sent frame");

  // ==========================================================================
  // Memory port
  // ==========================================================================

  write_address_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("aw changed while stalled");

  read_address_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("ar changed while stalled");

  write_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid)
  else $error("w dropped while stalled");

  write_format :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
                   {1'b0, m_axi_awaddr[11:0]} + ({5'b0, m_axi_awlen} + 13'd1) * 13'd32 <= 13'h1000)
  else $error("aw burst format");

  read_format :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
                   {1'b0, m_axi_araddr[11:0]} + ({5'b0, m_axi_arlen} + 13'd1) * 13'd32 <= 13'h1000)
  else $error("ar burst format");

  some_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0)
  else $error("write beat without a strobe");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  ingress_stall :
  cover property (@(posedge clk) s_axis_tvalid && !s_axis_tready);
  egress_backpressure :
  cover property (@(posedge clk) m_axis_tvalid && !m_axis_tready);
  interrupt_raised :
  cover property (@(posedge clk) $rose(irq));
endmodule
