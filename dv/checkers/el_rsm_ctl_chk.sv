// ============================================================================
// el_rsm_ctl_chk.sv : pin, stale-slot and list checker of one command engine
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_ctl_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tcp_valid,
    input logic                      tcp_ready,
    input logic [     EL_RSOP_W-1:0] tcp_op,
    input logic                      fc_valid,
    input logic [     EL_FLOW_W-1:0] fc_flow,
    input logic                      fc_op_valid,
    input logic                      fc_op_ready,
    input logic [     EL_FCOP_W-1:0] fc_op,
    input logic [     EL_FLOW_W-1:0] fc_op_flow,
    input logic                      put_valid,
    input logic                      put_ready,
    input logic                      mark_pending,
    input logic                      idle,
    input logic [EL_RSM_STATE_W-1:0] state,
    input logic [     EL_RSOP_W-1:0] cmd_op,
    input logic                      cmd_fresh,
    input logic                      list_given_up,
    input logic                      stale_mine,
    input logic                      stale_full,
    input logic                      stale_remove,
    input logic [EL_RSM_ENTRIES-1:0] list_valid,
    input logic [EL_RSM_ENTRIES-1:0] list_valid_s1,
    input logic [EL_RSM_ENTRIES-1:0] list_before,
    input logic [EL_RSM_ENTRIES-1:0] list_before_s1,
    input logic [EL_RSM_ENTRIES-1:0] list_overlap,
    input logic [EL_RSM_ENTRIES-1:0] list_overlap_s1,
    input logic [EL_RSM_ENTRIES-1:0] list_later,
    input logic [EL_RSM_ENTRIES-1:0] list_later_s1,
    input logic [EL_RSM_ENTRIES-1:0] list_inside,
    input logic [EL_RSM_ENTRIES-1:0] list_inside_s1,
    input logic [EL_RSM_ENTRIES-1:0] list_past_fin,
    input logic [EL_RSM_ENTRIES-1:0] list_past_fin_s1,
    input logic                      cmd_check,
    input logic                      list_all_held,
    input logic                      list_all_held_now
);

  // ==========================================================================
  // Pins
  // ==========================================================================
  // A HOLD hands its pin over; PIN and UNPIN take and give back, one at a
  // time, and every record goes out with the pin of its flow
  int pins;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pins <= 0;
    end else begin
      pins <= pins + ((tcp_valid && tcp_ready && (tcp_op == EL_RSOP_HOLD)) ? 1 : 0) +
          ((fc_op_valid && fc_op_ready) ? ((fc_op == EL_FCOP_PIN) ? 1 : -1) : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fc_op_valid |->
                   ((fc_op == EL_FCOP_PIN) ? (pins == 0) : ((fc_op == EL_FCOP_UNPIN) && (pins == 1))))
  else $error("el_rsm_ctl_chk: pins not balanced");

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |->
                   (pins == 1) && (fc_flow == fc_op_flow))
  else $error("el_rsm_ctl_chk: record without a pin on its flow");

  assert property (@(posedge clk) disable iff (!rst_n) tcp_valid && tcp_ready |-> (pins == 0))
  else $error("el_rsm_ctl_chk: command accepted while a pin is held");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> (pins == 0))
  else $error("el_rsm_ctl_chk: idle with a pin held");

  // A block goes back to the free cache with every write to it answered
  assert property (@(posedge clk) disable iff (!rst_n) put_valid && put_ready |-> !mark_pending)
  else $error("el_rsm_ctl_chk: block returned with a write outstanding");

  // ==========================================================================
  // Stale slots
  // ==========================================================================
  // The record of a kept slot is undefined, so it is never read
  assert property (@(posedge clk) disable iff (!rst_n) (state == EL_RSM_S_LIST_REQ) |-> !stale_mine)
  else $error("el_rsm_ctl_chk: list record of a stale slot read");

  // A record is given up only when its slot is kept or can be entered
  assert property (@(posedge clk) disable iff (!rst_n) list_given_up |-> stale_mine || !stale_full)
  else $error("el_rsm_ctl_chk: list record given up with no stale slot free");

  // Only a hold of a flow that holds nothing writes a kept slot, and only
  // its OKAY clears the entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == EL_RSM_S_LIST_AW) && stale_mine |-> (cmd_op == EL_RSOP_HOLD) && cmd_fresh)
  else $error("el_rsm_ctl_chk: stale slot written by a command that reads it");

  assert property (@(posedge clk) disable iff (!rst_n) stale_remove |->
                   (state == EL_RSM_S_LIST_B) && (cmd_op == EL_RSOP_HOLD) && cmd_fresh)
  else $error("el_rsm_ctl_chk: stale slot cleared without a fresh record");

  // ==========================================================================
  // List evaluation
  // ==========================================================================
  // The entry checks are registered during the scan and used at the
  // evaluation, so they must still match the record and the command there
  assert property (@(posedge clk) disable iff (!rst_n) (state == EL_RSM_S_EVAL) |->
                   ({list_valid_s1, list_before_s1, list_overlap_s1, list_later_s1,
                     list_inside_s1, list_past_fin_s1} ==
                    {list_valid, list_before, list_overlap, list_later, list_inside,
                     list_past_fin}))
  else $error("el_rsm_ctl_chk: list checks changed between the scan and the evaluation");

  // The coverage of a hold or compare is registered at the evaluation and
  // used until the command ends
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_check && !(state inside {EL_RSM_S_IDLE, EL_RSM_S_LIST_REQ, EL_RSM_S_LIST_RD,
                                                EL_RSM_S_SCAN_GO, EL_RSM_S_SCAN, EL_RSM_S_EVAL}) |->
                   (list_all_held == list_all_held_now))
  else $error("el_rsm_ctl_chk: registered coverage differs from the scan result");

endmodule

bind el_rsm_ctl el_rsm_ctl_chk u_el_rsm_ctl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tcp_valid        (tcp_valid),
    .tcp_ready        (tcp_ready),
    .tcp_op           (tcp_op),
    .fc_valid         (fc_valid),
    .fc_flow          (fc_flow),
    .fc_op_valid      (fc_op_valid),
    .fc_op_ready      (fc_op_ready),
    .fc_op            (fc_op),
    .fc_op_flow       (fc_op_flow),
    .put_valid        (put_valid),
    .put_ready        (put_ready),
    .mark_pending     (mark_pending),
    .idle             (idle),
    .state            (state),
    .cmd_op           (cmd_op),
    .cmd_fresh        (u_seq.cmd_fresh),
    .list_given_up    (list_given_up),
    .stale_mine       (stale_mine),
    .stale_full       (stale_full),
    .stale_remove     (stale_remove),
    .list_valid       (u_list.entry_valid),
    .list_valid_s1    (u_list.entry_valid_s1),
    .list_before      (u_list.entry_before),
    .list_before_s1   (u_list.entry_before_s1),
    .list_overlap     (u_list.entry_overlap),
    .list_overlap_s1  (u_list.entry_overlap_s1),
    .list_later       (u_list.entry_later),
    .list_later_s1    (u_list.entry_later_s1),
    .list_inside      (u_list.entry_inside),
    .list_inside_s1   (u_list.entry_inside_s1),
    .list_past_fin    (u_list.entry_past_fin),
    .list_past_fin_s1 (u_list.entry_past_fin_s1),
    .cmd_check        (cmd_check),
    .list_all_held    (list_all_held),
    .list_all_held_now((u_list.cmd_bytes || u_list.cmd_fin) && !u_list.cover_lead[31])
);
