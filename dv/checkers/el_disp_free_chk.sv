// ============================================================================
// el_disp_free_chk.sv : dispatcher free-slot search checker
// ============================================================================

module el_disp_free_chk #(
    parameter integer SLOTS = 256,
    parameter integer ID_W  = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] used,
    input logic             slot_valid,
    input logic             slot_take,
    input logic [ ID_W-1:0] slot_id,
    input logic             push,
    input logic [ ID_W-1:0] pick,
    input logic [      1:0] pair_valid,
    input logic [ ID_W-1:0] pair_head,
    input logic [ ID_W-1:0] pair_next
);

  // Hand-out handshake
  assert property (@(posedge clk) disable iff (!rst_n) slot_take |-> slot_valid)
  else $error("el_disp_free_chk: slot taken while none is ready");

  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_valid && !slot_take |=> slot_valid && $stable(slot_id))
  else $error("el_disp_free_chk: ready slot changed before it was taken");

  // Free slots only
  // The search reads used bits two cycles old. A slot taken meanwhile sits in
  // the pair, and the slot pushed in the previous cycle is skipped with its
  // group, so a pick is never a held or prefetched slot.
  assert property (@(posedge clk) disable iff (!rst_n) slot_take |-> !used[slot_id])
  else $error("el_disp_free_chk: slot %0d handed out while a packet holds it", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n)
                   push |-> !used[pick] &&
                            !(pair_valid[0] && pair_head == pick) &&
                            !(pair_valid[1] && pair_next == pick))
  else $error("el_disp_free_chk: slot %0d picked twice or while held", pick);

  assert property (@(posedge clk) disable iff (!rst_n)
                   pair_valid[1] |-> pair_valid[0] && pair_head != pair_next)
  else $error("el_disp_free_chk: prefetched pair holds slot %0d twice", pair_head);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(pair_valid[0] && used[pair_head]) && !(pair_valid[1] && used[pair_next]))
  else $error("el_disp_free_chk: prefetched slot held by a packet");

  // Refill
  // An empty pair is refilled within two cycles while any slot is free. It
  // runs empty only with fewer than 18 slots free: with 18 free, 17 lie
  // outside the pair, in at least two groups, so a group skipped for the
  // previous push never stops the refill.
  assert property (@(posedge clk) disable iff (!rst_n)
                   !slot_valid && !(&used) |-> ##[1:2] slot_valid)
  else $error("el_disp_free_chk: free slot not prefetched");

  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(slot_valid) && !slot_valid |-> $countones(used) > SLOTS - 18)
  else $error("el_disp_free_chk: prefetched pair ran empty with %0d slots free",
              SLOTS - $countones(used));

endmodule

bind el_disp_free el_disp_free_chk #(
    .SLOTS(DISP_SLOTS),
    .ID_W (EL_JOB_TAG_W)
) u_el_disp_free_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .used      (used),
    .slot_valid(slot_valid),
    .slot_take (slot_take),
    .slot_id   (slot_id),
    .push      (free_push),
    .pick      (free_pick),
    .pair_valid(free_pair_valid),
    .pair_head (free_pair[0]),
    .pair_next (free_pair[1])
);
