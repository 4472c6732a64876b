rtl/lib/el_rst_sync.v
rtl/lib/el_fifo.v
rtl/lib/el_fifo_sram.v
rtl/lib/el_rr_arb.v
rtl/lib/el_ram_sp.v
rtl/lib/el_ram_1r1w.v
rtl/lib/el_axi_arb.v
