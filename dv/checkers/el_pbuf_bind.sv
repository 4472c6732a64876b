// ============================================================================
// el_pbuf_bind.sv : free list and release order checker binds
// ============================================================================

bind el_pbuf_free el_pbuf_free_chk #(
    .CELLS      (CELLS),
    .CELL_WIDTH (CELL_W),
    .COUNT_WIDTH(COUNT_W)
) u_el_pbuf_free_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .egress_valid   (egress_valid),
    .egress_ready   (egress_ready),
    .egress_cell    (egress_cell),
    .walk_valid     (walk_valid),
    .walk_ready     (walk_ready),
    .walk_cell      (walk_cell),
    .prs_spare_valid(prs_spare_valid),
    .prs_spare_cell (prs_spare_cell),
    .prs_spare_take (prs_spare_take),
    .rsm_spare_valid(rsm_spare_valid),
    .rsm_spare_cell (rsm_spare_cell),
    .rsm_spare_take (rsm_spare_take),
    .push_accept    (push_accept),
    .free_cells     (free_cells),
    .fresh          (free_fresh),
    .ram_read       (free_from_ram),
    .ram_write      (free_write),
    .ram_rd_ptr     (free_rd_ptr),
    .ram_wr_ptr     (free_wr_ptr),
    .ram_wdata      (free_push_cell),
    .ram_count      (free_ram_count)
);

bind el_pbuf_rel el_pbuf_rel_chk #(
    .CELLS     (CELLS),
    .PKT_WIDTH (PKT_ID_W),
    .FLOWS     (FLOWS),
    .FLOW_WIDTH(FLOW_W)
) u_el_pbuf_rel_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tcp_valid     (tcp_valid),
    .tcp_ready     (tcp_ready),
    .tcp_pkt       (tcp_pkt),
    .tcp_flow      (tcp_flow),
    .tcp_tracked   (tcp_tracked),
    .tcp_vd_valid  (tcp_vd_valid),
    .tcp_verdict   (tcp_verdict),
    .tcp_end       (tcp_end),
    .act_valid     (act_valid),
    .act_ready     (act_ready),
    .act_pkt       (act_pkt),
    .act_verdict   (act_verdict),
    .prs_vd_valid  (prs_vd_valid),
    .prs_vd_ready  (prs_vd_ready),
    .prs_vd_pkt    (prs_vd_pkt),
    .prs_vd_verdict(prs_vd_verdict),
    .rsm_vd_valid  (rsm_vd_valid),
    .rsm_vd_ready  (rsm_vd_ready),
    .rsm_vd_pkt    (rsm_vd_pkt),
    .fill_valid    (fill_valid),
    .fill_flow     (fill_flow),
    .rel_valid     (rel_valid),
    .rel_ready     (rel_ready),
    .rel_pkt       (rel[PKT_ID_W-1:0]),
    .rel_flow      (rel[PKT_ID_W+:FLOW_W]),
    .rel_unpin     (rel[PKT_ID_W+FLOW_W]),
    .rel_fwd       (rel[PKT_ID_W+FLOW_W+1]),
    .rel_blocked   (rel[PKT_ID_W+FLOW_W+2]),
    .rel_answer    (rel[PKT_ID_W+FLOW_W+5]),
    .busy          (busy),
    .tcp_issue     (tcp_pop),
    .act_issue     (act_pop)
);
