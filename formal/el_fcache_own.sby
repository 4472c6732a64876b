# ============================================================================
# el_fcache_own.sby : exclusive flow-context ownership in el_fcache
# ============================================================================

[tasks]
bmc
reach
deep
cover

[options]
bmc: mode bmc
reach: mode bmc
deep: mode bmc
cover: mode cover
timeout 900
bmc: depth 24
reach: depth 24
reach: expect fail
deep: depth 28
deep: timeout 7200
cover: depth 27
cover: timeout 7200

[engines]
bmc: abc bmc3
reach: abc bmc3
deep: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -I . --top el_fcache_own_formal el_fifo.v el_fifo_sram.v el_ram_sp.v el_ram_1r1w.v el_rr_arb.v el_fcache_issue.v el_fcache_own.v el_fcache_tags.v el_fcache_search.v el_fcache_keys.v el_fcache_records.v el_fcache_decide.v el_fcache_l2.v el_fcache_credit.v el_fcache_pipe.v el_fcache_ctx.v el_fcache_sweep.v el_fcache_hold.v el_fcache.v el_fcache_own_formal.sv
reach: read_slang -I . -G REACH=1 --top el_fcache_own_formal el_fifo.v el_fifo_sram.v el_ram_sp.v el_ram_1r1w.v el_rr_arb.v el_fcache_issue.v el_fcache_own.v el_fcache_tags.v el_fcache_search.v el_fcache_keys.v el_fcache_records.v el_fcache_decide.v el_fcache_l2.v el_fcache_credit.v el_fcache_pipe.v el_fcache_ctx.v el_fcache_sweep.v el_fcache_hold.v el_fcache.v el_fcache_own_formal.sv
deep: read_slang -I . --top el_fcache_own_formal el_fifo.v el_fifo_sram.v el_ram_sp.v el_ram_1r1w.v el_rr_arb.v el_fcache_issue.v el_fcache_own.v el_fcache_tags.v el_fcache_search.v el_fcache_keys.v el_fcache_records.v el_fcache_decide.v el_fcache_l2.v el_fcache_credit.v el_fcache_pipe.v el_fcache_ctx.v el_fcache_sweep.v el_fcache_hold.v el_fcache.v el_fcache_own_formal.sv
cover: read_slang -I . -G COVER=1 --top el_fcache_own_formal el_fifo.v el_fifo_sram.v el_ram_sp.v el_ram_1r1w.v el_rr_arb.v el_fcache_issue.v el_fcache_own.v el_fcache_tags.v el_fcache_search.v el_fcache_keys.v el_fcache_records.v el_fcache_decide.v el_fcache_l2.v el_fcache_credit.v el_fcache_pipe.v el_fcache_ctx.v el_fcache_sweep.v el_fcache_hold.v el_fcache.v el_fcache_own_formal.sv
prep -top el_fcache_own_formal
# The context store is left out: its outputs toward the pipeline and el_tcp
# are free in every cycle, so the check holds whatever it does. Outputs that
# the harness leaves open are removed by prep and need no cut.
cutpoint el_fcache_own_formal/u_dut.u_ctx.cmd_count el_fcache_own_formal/u_dut.u_ctx.rsm_count
cutpoint el_fcache_own_formal/u_dut.u_ctx.tcp_ctx_ready el_fcache_own_formal/u_dut.u_ctx.tcp_valid
cutpoint el_fcache_own_formal/u_dut.u_ctx.tcp_pkt el_fcache_own_formal/u_dut.u_ctx.tcp_flow
cutpoint el_fcache_own_formal/u_dut.u_ctx.tcp_ctx el_fcache_own_formal/u_dut.u_ctx.tcp_status
cutpoint el_fcache_own_formal/u_dut.u_ctx.tcp_rsm_valid el_fcache_own_formal/u_dut.u_ctx.wb_grant
cutpoint el_fcache_own_formal/u_dut.u_ctx.wb_ctx el_fcache_own_formal/u_dut.u_ctx.victim_ready_valid
cutpoint el_fcache_own_formal/u_dut.u_ctx.victim_ready_index el_fcache_own_formal/u_dut.u_ctx.victim_ready_dirty
cutpoint el_fcache_own_formal/u_dut.u_ctx.victim_lent_clear el_fcache_own_formal/u_dut.u_ctx.victim_lent_index
cutpoint el_fcache_own_formal/u_dut.u_ctx.fill_read el_fcache_own_formal/u_dut.u_ctx.fill_read_index
cutpoint el_fcache_own_formal/u_dut.u_ctx.sweep_valid el_fcache_own_formal/u_dut.u_ctx.sweep_flow
cutpoint el_fcache_own_formal/u_dut.u_ctx.sweep_fp el_fcache_own_formal/u_dut.u_ctx.sweep_ctx
cutpoint el_fcache_own_formal/u_dut.u_ctx.install_valid el_fcache_own_formal/u_dut.u_ctx.install_flow
cutpoint el_fcache_own_formal/u_dut.u_ctx.copy_busy el_fcache_own_formal/u_dut.u_ctx.idle
cutpoint el_fcache_own_formal/u_dut.u_ctx.evict_valid el_fcache_own_formal/u_dut.u_ctx.evict_victim
cutpoint el_fcache_own_formal/u_dut.u_ctx.evict_read_valid el_fcache_own_formal/u_dut.u_ctx.evict_read_flow
cutpoint el_fcache_own_formal/u_dut.u_ctx.install_stamp
opt_clean
memory_map
opt_clean
# Out-of-range selects read as free values, as ABC takes no undefined bits
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../rtl/lib/el_fifo.v
../rtl/lib/el_fifo_sram.v
../rtl/lib/el_ram_sp.v
../rtl/lib/el_ram_1r1w.v
../rtl/lib/el_rr_arb.v
../rtl/fcache/el_fcache_issue.v
../rtl/fcache/el_fcache_own.v
../rtl/fcache/el_fcache_tags.v
../rtl/fcache/el_fcache_search.v
../rtl/fcache/el_fcache_keys.v
../rtl/fcache/el_fcache_records.v
../rtl/fcache/el_fcache_decide.v
../rtl/fcache/el_fcache_l2.v
../rtl/fcache/el_fcache_credit.v
../rtl/fcache/el_fcache_pipe.v
../rtl/fcache/el_fcache_ctx.v
../rtl/fcache/el_fcache_sweep.v
../rtl/fcache/el_fcache_hold.v
../rtl/fcache/el_fcache.v
../rtl/include/el_defs.vh
../rtl/include/el_ftbl_defs.vh
../rtl/include/el_fcache_defs.vh
../rtl/include/el_rsm_defs.vh
el_fcache_own_formal.sv
