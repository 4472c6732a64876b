// ============================================================================
// el_ftbl_chk.sv : flow table lock and handshake checker
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_chk (
    input logic clk,
    input logic rst_n
);

  // ==========================================================================
  // Lock table
  // ==========================================================================
  logic lock_conflict;
  logic kick_conflict;

  // An insert waiting for the kick-out engine holds locks that only the sweep
  // respects, so it may share a bucket with another operation, and so may an
  // insert that claims its buckets until the others have left them, and an
  // operation that waits for the locks of earlier ones.
  logic [EL_FT_OPS-1:0] lock_shared;

  always_comb begin
    for (int op = 0; op < EL_FT_OPS; op++) begin
      lock_shared[op] = el_ftbl.u_ops.op_phase[op] == EL_FT_KICK_WAIT
                        || el_ftbl.u_ops.op_phase[op] == EL_FT_KICK_CLAIM
                        || el_ftbl.u_lock.op_waiting[op];
    end
  end

  always_comb begin
    lock_conflict = 1'b0;
    for (int first = 0; first < EL_FT_OPS; first++) begin
      for (int second = first + 1; second < EL_FT_OPS; second++) begin
        if (el_ftbl.u_lock.lock_valid_q[first] && el_ftbl.u_lock.lock_valid_q[second]
            && !lock_shared[first] && !lock_shared[second]) begin
          if (el_ftbl.u_lock.lock_first_q[first] == el_ftbl.u_lock.lock_first_q[second]) begin
            lock_conflict = 1'b1;
          end
          if (el_ftbl.u_lock.lock_pair_q[second]
              && el_ftbl.u_lock.lock_first_q[first] == el_ftbl.u_lock.lock_second_q[second]) begin
            lock_conflict = 1'b1;
          end
          if (el_ftbl.u_lock.lock_pair_q[first]
              && el_ftbl.u_lock.lock_second_q[first] == el_ftbl.u_lock.lock_first_q[second]) begin
            lock_conflict = 1'b1;
          end
          if (el_ftbl.u_lock.lock_pair_q[first] && el_ftbl.u_lock.lock_pair_q[second]
              && el_ftbl.u_lock.lock_second_q[first] == el_ftbl.u_lock.lock_second_q[second]) begin
            lock_conflict = 1'b1;
          end
        end
      end
    end
  end

  // kick-out path locks against each other and against operations not
  // waiting for the engine
  always_comb begin
    kick_conflict = 1'b0;
    for (int path = 0; path < EL_FT_KICK_NODES; path++) begin
      if (el_ftbl.u_lock.kick_valid_q[path]) begin
        for (int other = path + 1; other < EL_FT_KICK_NODES; other++) begin
          if (el_ftbl.u_lock.kick_valid_q[other]
              && el_ftbl.u_lock.kick_bucket_q[path] == el_ftbl.u_lock.kick_bucket_q[other]) begin
            kick_conflict = 1'b1;
          end
        end
        for (int op = 0; op < EL_FT_OPS; op++) begin
          if (el_ftbl.u_lock.lock_valid_q[op] && !el_ftbl.u_lock.kick_query_skip[op]
              && (el_ftbl.u_lock.lock_first_q[op] == el_ftbl.u_lock.kick_bucket_q[path]
                  || (el_ftbl.u_lock.lock_pair_q[op]
                      && el_ftbl.u_lock.lock_second_q[op] == el_ftbl.u_lock.kick_bucket_q[path]))) begin
            kick_conflict = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !kick_conflict)
  else $error("el_ftbl_chk: a kick-out path bucket is held twice");

  // No two operations own one bucket
  assert property (@(posedge clk) disable iff (!rst_n) !lock_conflict)
  else $error("el_ftbl_chk: two operations hold one bucket");

  // A waiting operation issues nothing and stays in its first phase
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|((el_ftbl.ar_take | el_ftbl.aw_take) & el_ftbl.u_lock.op_waiting)))
  else $error("el_ftbl_chk: an operation issued an access while it waited for a lock");

  for (genvar op = 0; op < EL_FT_OPS; op++) begin : g_waiting
    assert property (@(posedge clk) disable iff (!rst_n)
        el_ftbl.u_lock.op_waiting[op] |-> el_ftbl.u_ops.op_phase[op] == EL_FT_SIG_FIRST
            || el_ftbl.u_ops.op_phase[op] == EL_FT_CTX_WRITE
            || el_ftbl.u_ops.op_phase[op] == EL_FT_BLOCK_READ)
    else $error("el_ftbl_chk: operation %0d left its first phase while it waited", op);
  end

  // A lock is held exactly while its operation is active, until a load gives
  // it back at the end of its key read
  logic [EL_FT_OPS-1:0] lock_returned;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_returned <= '0;
    end else begin
      for (int op = 0; op < EL_FT_OPS; op++) begin
        if (el_ftbl.load_unlock_valid && int'(el_ftbl.load_unlock_op) == op) lock_returned[op] <= 1'b1;
        else if (el_ftbl.u_ops.op_phase[op] == EL_FT_FREE) lock_returned[op] <= 1'b0;
      end
    end
  end

  for (genvar op = 0; op < EL_FT_OPS; op++) begin : g_op
    assert property (@(posedge clk) disable iff (!rst_n)
        el_ftbl.u_lock.lock_valid_q[op]
            == (el_ftbl.u_ops.op_phase[op] != EL_FT_FREE && !lock_returned[op]))
    else $error("el_ftbl_chk: lock of operation %0d out of step with its phase", op);

    // only a load in its answer phase has given its lock back
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_returned[op] |-> el_ftbl.u_ops.op_phase[op] == EL_FT_RESPOND
            || el_ftbl.u_ops.op_phase[op] == EL_FT_FREE)
    else $error("el_ftbl_chk: operation %0d went on after giving its lock back", op);
  end

  // the lock is given back by the last beat of a key read
  assert property (@(posedge clk) disable iff (!rst_n) el_ftbl.load_unlock_valid |->
      el_ftbl.u_ops.op_phase[el_ftbl.load_unlock_op] == EL_FT_KEY_WAIT
      && el_ftbl.u_lock.lock_valid_q[el_ftbl.load_unlock_op])
  else $error("el_ftbl_chk: lock given back outside the end of a key read");

  // ==========================================================================
  // Kick-out engine seats
  // ==========================================================================
  int seated;

  always_comb begin
    seated = 0;
    for (int op = 0; op < EL_FT_OPS; op++) begin
      if (el_ftbl.u_ops.op_phase[op] == EL_FT_KICK_WAIT || el_ftbl.u_ops.op_phase[op] == EL_FT_KICK_CLAIM
          || el_ftbl.u_ops.op_phase[op] == EL_FT_KICK) begin
        seated++;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) seated <= EL_FT_KICK_SEATS)
  else $error("el_ftbl_chk: %0d inserts hold the kick-out engine", seated);

  // The engine starts only an insert that has claimed its buckets, and works
  // for it until it finishes
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.kick_start |-> el_ftbl.u_ops.op_phase[el_ftbl.kick_wait_op] == EL_FT_KICK_CLAIM)
  else $error("el_ftbl_chk: kick-out engine started for an insert that has not claimed its buckets");

  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.kick_busy |-> el_ftbl.u_ops.op_phase[el_ftbl.kick_op] == EL_FT_KICK)
  else $error("el_ftbl_chk: kick-out engine busy for an insert not in its phase");

  // A stopped search has moved nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.kick_finish && el_ftbl.kick_aborted |-> !el_ftbl.kick_found && $past(el_ftbl.kick_searching))
  else $error("el_ftbl_chk: a search stopped after its moves began");

  // Clearing writes stay within their attempt limit
  for (genvar op = 0; op < EL_FT_OPS; op++) begin : g_clears
    assert property (@(posedge clk) disable iff (!rst_n) 32'(el_ftbl.u_ops.op_clears[op]) <= EL_FT_CLEAR_TRIES)
    else $error("el_ftbl_chk: operation %0d cleared its entry too often", op);
  end

  // ==========================================================================
  // Lost-slot table
  // ==========================================================================
  logic lost_twice;
  logic lost_answered;
  logic lost_victim;

  always_comb begin
    lost_twice    = 1'b0;
    lost_answered = 1'b0;
    lost_victim   = 1'b0;
    for (int first = 0; first < EL_FT_LOST_SLOTS; first++) begin
      if (el_ftbl.u_lost.valid_q[first]) begin
        for (int second = first + 1; second < EL_FT_LOST_SLOTS; second++) begin
          if (el_ftbl.u_lost.valid_q[second]
              && el_ftbl.u_lost.slot_q[first] == el_ftbl.u_lost.slot_q[second]) begin
            lost_twice = 1'b1;
          end
        end
        if (el_ftbl.u_lost.slot_q[first] == el_ftbl.build_slot) lost_answered = 1'b1;
        if (el_ftbl.u_lost.slot_q[first] == {el_ftbl.u_kick.expand_bucket, el_ftbl.u_kick.try_q}) begin
          lost_victim = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !lost_twice)
  else $error("el_ftbl_chk: one slot entered twice in the lost-slot table");

  // Only the operation that ends at its last write response updates the
  // table, and a record always finds a place.
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(el_ftbl.u_ops.lost_record | el_ftbl.u_ops.lost_remove))
  else $error("el_ftbl_chk: two lost-slot table updates in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.lost_update_valid |-> el_ftbl.axi_bvalid && !el_ftbl.clear_active
          && (el_ftbl.u_ops.lost_record | el_ftbl.u_ops.lost_remove) == EL_FT_OPS'(1) << el_ftbl.axi_btag)
  else $error("el_ftbl_chk: lost-slot table updated by an operation without a write response");

  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.u_lost.update_valid_q && el_ftbl.u_lost.update_record_q
          |-> (|el_ftbl.u_lost.update_match) || !(&el_ftbl.u_lost.valid_q))
  else $error("el_ftbl_chk: lost-slot record without a free place");

  // A lost slot is never answered with its context half, and never moved
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.build_done && el_ftbl.build_kind == EL_FT_KIND_LOOKUP && el_ftbl.build_status == EL_LKS_HIT
          |-> !lost_answered)
  else $error("el_ftbl_chk: lookup answered HIT for a slot in the lost-slot table");

  // An insert answered NEW has written its entry whole, and leaves no place
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.build_done && el_ftbl.build_kind == EL_FT_KIND_LOOKUP && el_ftbl.build_status == EL_LKS_NEW
          && !el_ftbl.build_lost |-> !lost_answered)
  else $error("el_ftbl_chk: inserted flow answered NEW while its slot is in the lost-slot table");

  assert property (@(posedge clk) disable iff (!rst_n) el_ftbl.kick_lock_set |-> !lost_victim)
  else $error("el_ftbl_chk: kick-out took a victim in the lost-slot table");

  // ==========================================================================
  // Hold loads
  // ==========================================================================
  // Every hold-load operation belongs to exactly one active load, and none
  // sends a probe
  int hold_ops;
  int hold_active;

  always_comb begin
    hold_ops = 0;
    hold_active = 0;
    for (int op = 0; op < EL_FT_OPS; op++) begin
      if (el_ftbl.u_ops.op_phase[op] != EL_FT_FREE && el_ftbl.u_ops.op_kind[op] == EL_FT_KIND_SWEEP
          && el_ftbl.u_ops.op_hold[op]) begin
        hold_ops++;
      end
    end
    for (int load = 0; load < EL_FT_HOLD_LOADS; load++) begin
      if (el_ftbl.u_sweep.load_active_q[load]) hold_active++;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) hold_ops == hold_active)
  else $error("el_ftbl_chk: %0d hold-load operations for %0d active loads", hold_ops, hold_active);

  for (genvar load = 0; load < EL_FT_HOLD_LOADS; load++) begin : g_load
    assert property (@(posedge clk) disable iff (!rst_n)
        el_ftbl.u_sweep.load_active_q[load] |->
            el_ftbl.u_sweep.load_busy_q[load]
            && el_ftbl.u_ops.op_phase[el_ftbl.u_sweep.load_op_q[load]] != EL_FT_FREE
            && el_ftbl.u_ops.op_hold[el_ftbl.u_sweep.load_op_q[load]])
    else $error("el_ftbl_chk: hold load %0d names an operation that is not its own", load);
  end

  for (genvar op = 0; op < EL_FT_OPS; op++) begin : g_hold_probe
    assert property (@(posedge clk) disable iff (!rst_n)
        el_ftbl.u_ops.op_phase[op] == EL_FT_PROBE |-> !el_ftbl.u_ops.op_hold[op])
    else $error("el_ftbl_chk: hold-load operation %0d in the probe phase", op);
  end

  // ==========================================================================
  // DRAM responses
  // ==========================================================================
  // Write response for an operation with a write outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.axi_bvalid && !el_ftbl.clear_active |-> el_ftbl.u_ops.op_writes[el_ftbl.axi_btag] != 2'd0)
  else $error("el_ftbl_chk: write response without an outstanding write");

  // A partial strobe covers exactly one signature entry
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.axi_wvalid && el_ftbl.axi_wstrb != '1 |-> el_ftbl.axi_wlast
          && el_ftbl.axi_wstrb inside {32'h0000_00ff, 32'h0000_ff00, 32'h00ff_0000, 32'hff00_0000})
  else $error("el_ftbl_chk: partial write strobe other than one signature entry");

  // Read data for an operation that waits for it
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.r_valid_q |-> (el_ftbl.r_sig_beat || el_ftbl.r_slot_beat || (el_ftbl.r_phase == EL_FT_BLOCK_WAIT)
                              || el_ftbl.r_key_beat || el_ftbl.r_kick_beat))
  else $error("el_ftbl_chk: read data for an operation that does not wait for it");

  // ==========================================================================
  // Cache ports
  // ==========================================================================
  // Nothing accepted before the table is cleared
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.fc_req_ready |-> el_ftbl.table_ready)
  else $error("el_ftbl_chk: request accepted before the table is ready");

  // One probe at a time
  assert property (@(posedge clk) disable iff (!rst_n)
      el_ftbl.fc_probe_rvalid |-> el_ftbl.u_sweep.probe_state_q == 2'd2)
  else $error("el_ftbl_chk: probe answer without a probe");

  el_hs_chk #(
      .WIDTH(EL_FTQ_KIND_W + EL_FTQ_TAG_W + EL_LKS_W + EL_SLOT_W + EL_CTX_W)
  ) u_response_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (el_ftbl.fc_rsp_valid),
      .ready  (el_ftbl.fc_rsp_ready),
      .payload({el_ftbl.fc_rsp_ctx, el_ftbl.fc_rsp_slot, el_ftbl.fc_rsp_status,
                el_ftbl.fc_rsp_tag, el_ftbl.fc_rsp_kind})
  );

  el_hs_chk #(
      .WIDTH(EL_FP_W + EL_SLOT_W)
  ) u_probe_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (el_ftbl.fc_probe_valid),
      .ready  (el_ftbl.fc_probe_ready),
      .payload({el_ftbl.fc_probe_fp, el_ftbl.fc_probe_slot})
  );

  el_hs_chk #(
      .WIDTH(EL_KEY_W + 2 * EL_BUCKET_W + EL_FP_W + 2 + EL_AUX_W)
  ) u_age_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (el_ftbl.fc_age_valid),
      .ready  (el_ftbl.fc_age_ready),
      .payload({el_ftbl.fc_age_key, el_ftbl.fc_age_bucket1, el_ftbl.fc_age_bucket2,
                el_ftbl.fc_age_fp, el_ftbl.fc_age_hold, el_ftbl.fc_age_dir, el_ftbl.fc_age_aux})
  );

  el_hs_chk #(
      .WIDTH(EL_SLOT_W + 1 + EL_AUX_W)
  ) u_hold_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (el_ftbl.fc_hold_valid),
      .ready  (el_ftbl.fc_hold_ready),
      .payload({el_ftbl.fc_hold_slot, el_ftbl.fc_hold_dir, el_ftbl.fc_hold_aux})
  );

  el_hs_chk #(
      .WIDTH(EL_EVENT_W)
  ) u_event_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (el_ftbl.evq_valid),
      .ready  (el_ftbl.evq_ready),
      .payload(el_ftbl.evq_event)
  );

endmodule

bind el_ftbl el_ftbl_chk u_ftbl_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
