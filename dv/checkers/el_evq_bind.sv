// ============================================================================
// el_evq_bind.sv : ring checker bind for el_evq
// ============================================================================

bind el_evq el_evq_ring_chk #(
    .EVENT_WIDTH(EL_EVENT_W),
    .ADDR_WIDTH (EL_AXI_ADDR_W),
    .TIME_LSB   (EL_EV_TIME_LSB),
    .TIME_WIDTH (EL_TIME_W)
) u_el_evq_ring_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .src_valid         ({csr_valid, rsm_valid, ftbl_valid, tcp_valid, act_valid}),
    .src_ready         ({csr_ready, rsm_ready, ftbl_ready, tcp_ready, act_ready}),
    .src_event         ({csr_event, rsm_event, ftbl_event, tcp_event, act_event}),
    .axi_awvalid       (axi_awvalid),
    .axi_awready       (axi_awready),
    .axi_awaddr        (axi_awaddr),
    .axi_wvalid        (axi_wvalid),
    .axi_wready        (axi_wready),
    .axi_wdata         (axi_wdata),
    .axi_bvalid        (axi_bvalid),
    .axi_bready        (axi_bready),
    .axi_berror        (axi_bresp[1]),
    .cfg_ring_base     (cfg_ring_base),
    .cfg_ring_size_log2(cfg_ring_size_log2),
    .cfg_ring_tail     (cfg_ring_tail),
    .now               (now),
    .ring_head         (ring_head),
    .cnt_inc           (cnt_inc)
);
