// ============================================================================
// el_lib_bind.sv : checker binds for the shared blocks
// ============================================================================

bind el_fifo el_fifo_chk #(
    .DEPTH      (DEPTH),
    .COUNT_WIDTH($clog2(DEPTH + 1)),
    .EAGER_HEAD (1'b1)
) u_el_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind el_fifo el_hs_chk #(
    .WIDTH(WIDTH)
) u_el_fifo_out_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload(out_data)
);

bind el_fifo_sram el_fifo_chk #(
    .DEPTH      (DEPTH),
    .COUNT_WIDTH($clog2(DEPTH + 1)),
    .EAGER_HEAD (1'b0)
) u_el_fifo_sram_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind el_fifo_sram el_hs_chk #(
    .WIDTH(WIDTH)
) u_el_fifo_sram_out_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload(out_data)
);
