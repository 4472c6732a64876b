// ============================================================================
// el_fcache_epoch_chk.sv : drop records against the stored epoch
// ============================================================================

`include "el_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_epoch_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic [           EL_FC_BANKS-1:0] record_write,
    input logic [EL_FC_BANKS*EL_EPOCH_W-1:0] record_epoch,
    input logic [EL_FC_BANKS*EL_EPOCH_W-1:0] stored_epoch
);

  // ==========================================================================
  // Epoch order
  // ==========================================================================
  // A drop record that finds the epoch before its own in the bank was sent
  // for a connection whose epoch write from el_tcp had not landed yet. The
  // record would be discarded and its frame's bytes left unmarked.
  for (genvar bank = 0; bank < EL_FC_BANKS; bank++) begin : g_bank
    wire [EL_EPOCH_W-1:0] record = record_epoch[bank*EL_EPOCH_W+:EL_EPOCH_W];
    wire [EL_EPOCH_W-1:0] stored = stored_epoch[bank*EL_EPOCH_W+:EL_EPOCH_W];
    wire [EL_EPOCH_W-1:0] stored_next = stored + 1'b1;

    assert property (@(posedge clk) disable iff (!rst_n)
        record_write[bank] |-> record != stored_next)
    else $error("el_fcache_epoch_chk: drop record ahead of the epoch write, bank %0d", bank);
  end

endmodule

bind el_fcache_ctx el_fcache_epoch_chk u_el_fcache_epoch_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .record_write(wb_pending & wb_record),
    .record_epoch({wb_epoch[3], wb_epoch[2], wb_epoch[1], wb_epoch[0]}),
    .stored_epoch({
      g_bank[3].ram_rdata[EL_CTX_EPOCH_LSB+:EL_EPOCH_W],
      g_bank[2].ram_rdata[EL_CTX_EPOCH_LSB+:EL_EPOCH_W],
      g_bank[1].ram_rdata[EL_CTX_EPOCH_LSB+:EL_EPOCH_W],
      g_bank[0].ram_rdata[EL_CTX_EPOCH_LSB+:EL_EPOCH_W]
    })
);
