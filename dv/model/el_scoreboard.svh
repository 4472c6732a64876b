// ============================================================================
// el_scoreboard.svh : egress frames, events and counters against the model
// ============================================================================

class el_scoreboard;
  el_ref_model model;
  longint      matched;
  longint      received;
  longint      retired;
  string       slot_of_key [string];
  longint      egress_of   [string];

  function new(el_ref_model expected_model);
    model    = expected_model;
    matched  = 0;
    received = 0;
    retired  = 0;
  endfunction

  // Every frame the model forwards is queued and counted in its TX_FRAMES, so
  // the frames still pending are that count less the frames retired here.
  function longint pending();
    return model.counter[el_ref_model::TX_FRAMES] - retired;
  endfunction

  function longint pending_walk();
    longint count = longint'(model.unordered.size());
    foreach (model.expected[key]) count += longint'(model.expected[key].frames.size());
    return count;
  endfunction

  function void check_pending();
    if (pending() != pending_walk())
      el_report::error($sformatf("scoreboard: %0d frames pending by count, %0d in the queues",
                                 pending(), pending_walk()));
  endfunction

  // A flow's frames must leave in model order; unordered frames may leave at any time.
  function void check_frame(el_frame frame);
    el_packet packet = new();
    el_frame  head;
    received++;
    packet.parse(frame);
    if (packet.key != "" && model.expected.exists(packet.key) &&
        model.expected[packet.key].frames.size() > 0) begin
      head = model.expected[packet.key].frames[0];
      if (head.same(frame)) begin
        void'(model.expected[packet.key].frames.pop_front());
        retired++;
        matched++;
        count_egress(packet.key);
        return;
      end
    end
    // a forwarded error frame may carry the same bytes as a later frame of its flow
    foreach (model.unordered[index]) begin
      if (model.unordered[index].same(frame)) begin
        model.unordered.delete(index);
        retired++;
        matched++;
        count_egress(packet.key);
        return;
      end
    end
    if (packet.key != "" && model.expected.exists(packet.key)) begin
      foreach (model.expected[packet.key].frames[index]) begin
        if (model.expected[packet.key].frames[index].same(frame)) begin
          el_report::error($sformatf(
                           "flow order: %s left ahead of %0d earlier frames of its flow, expected %s",
                           frame.describe(), index, model.expected[packet.key].frames[0].describe()));
          model.expected[packet.key].frames.delete(index);
          retired++;
          return;
        end
      end
    end
    el_report::error($sformatf("unexpected egress %s (dropped, duplicated or altered)",
                               frame.describe()));
  endfunction

  local function void count_egress(string key);
    if (key == "") return;
    egress_of[key] = (egress_of.exists(key) ? egress_of[key] : 0) + 1;
  endfunction

  // One line per flow: the first missing frame and how many follow it.
  function void check_drained();
    check_pending();
    foreach (model.expected[key])
      if (model.expected[key].frames.size() > 0)
        el_report::error($sformatf("missing egress: %0d frames of a flow from %s",
                                   model.expected[key].frames.size(),
                                   model.expected[key].frames[0].describe()));
    foreach (model.unordered[index])
      el_report::error($sformatf("missing unordered egress %s", model.unordered[index].describe()));
  endfunction

  // Frames the model expected but a block reset lost are forgiven.
  function void forget_pending();
    retired += pending_walk();
    foreach (model.expected[key]) model.expected[key].frames.delete();
    model.unordered.delete();
  endfunction

  // Ring records against the model's events; slots must stay constant per flow.
  // AXI_ERROR records of one client may repeat up to error_spare times beyond
  // the model's, because each error that arrives after the waiting record has
  // entered the ring takes a further record (specification, section 10.3).
  // A refusal made while four TABLE_FULL records wait writes none (section 8.3),
  // so the ring may hold fewer of them than the model, but every one must match
  // a refusal, and the first four refusals always find room.
  // EVASION records beyond the model's are accepted up to the model's count
  // of frames dropped behind a block of the same phase (section 11).
  function void check_events(el_event seen[$], longint error_spare = 0);
    string expected_signatures[$];
    string seen_signatures    [$];
    int    expected_errors    [string];
    int    seen_errors        [string];
    int    expected_refusals  [string];
    int    expected_evasions  [string];
    int    seen_evasions      [string];
    longint spare_used = 0;
    longint evasion_spare = 0;
    longint refusals   = 0;
    longint written    = 0;
    `EL_COVER(ring_records(seen))
    foreach (model.events[index]) begin
      if (model.events[index].kind == el_event::TABLE_FULL) begin
        expected_refusals[model.events[index].signature()]++;
        refusals++;
        continue;
      end
      expected_signatures.push_back(model.events[index].signature());
      if (model.events[index].kind == el_event::AXI_ERROR)
        expected_errors[model.events[index].signature()]++;
      if (model.events[index].kind == el_event::EVASION)
        expected_evasions[model.events[index].signature()]++;
    end
    foreach (seen[index]) begin
      if (seen[index].kind == el_event::TABLE_FULL) begin
        written++;
        if (expected_refusals.exists(seen[index].signature()) &&
            expected_refusals[seen[index].signature()] > 0)
          expected_refusals[seen[index].signature()]--;
        else
          el_report::error($sformatf("TABLE_FULL record '%s' matches no refusal of the model",
                                     seen[index].signature()));
        continue;
      end
      if (seen[index].kind == el_event::AXI_ERROR && expected_errors.exists(seen[index].signature())) begin
        seen_errors[seen[index].signature()]++;
        if (seen_errors[seen[index].signature()] > expected_errors[seen[index].signature()]) begin
          spare_used++;
          continue;
        end
      end
      if (seen[index].kind == el_event::EVASION) begin
        seen_evasions[seen[index].signature()]++;
        if ((!expected_evasions.exists(seen[index].signature()) ||
             seen_evasions[seen[index].signature()] > expected_evasions[seen[index].signature()]) &&
            evasion_spare < model.blocked_event_slack) begin
          evasion_spare++;
          continue;
        end
      end
      seen_signatures.push_back(seen[index].signature());
    end
    if (evasion_spare > 0)
      el_report::note($sformatf("event ring holds %0d EVASION records of frames dropped behind a block (at most %0d accepted)",
                                evasion_spare, model.blocked_event_slack));
    if (written < (refusals < 4 ? refusals : 4))
      el_report::error($sformatf("event ring holds %0d TABLE_FULL records for %0d refusals",
                                 written, refusals));
    else if (written < refusals)
      el_report::note($sformatf("event ring holds %0d TABLE_FULL records for %0d refusals",
                                written, refusals));
    if (spare_used > error_spare)
      el_report::error($sformatf("event ring holds %0d AXI_ERROR records beyond the model's, at most %0d accepted",
                                 spare_used, error_spare));
    else if (spare_used > 0)
      el_report::note($sformatf("event ring holds %0d further AXI_ERROR records (at most %0d accepted)",
                                spare_used, error_spare));
    expected_signatures.sort();
    seen_signatures.sort();
    if (expected_signatures.size() != seen_signatures.size())
      el_report::error($sformatf("event ring holds %0d records, model wrote %0d",
                                 seen_signatures.size(), expected_signatures.size()));
    for (int index = 0; index < expected_signatures.size() && index < seen_signatures.size(); index++)
      if (expected_signatures[index] != seen_signatures[index]) begin
        el_report::error($sformatf("event differs: ring '%s' model '%s'", seen_signatures[index],
                                   expected_signatures[index]));
        break;
      end
  endfunction

  // Counters the model predicts exactly; cache and table counters depend on the block.
  function void check_counter(int index, longint value, string name);
    if (value != model.counter[index])
      el_report::error($sformatf("counter %s read %0d, model %0d", name, value,
                                 model.counter[index]));
  endfunction

  // ==========================================================================
  // Frame accounting
  // ==========================================================================

  // Every accepted frame leaves once or is dropped by a stated policy. The
  // model's own frames must add up, the block's drops (RX_FRAMES - TX_FRAMES)
  // must equal the model's, and every frame counted at egress must have been
  // seen by the host and checked here.
  function void check_accounting(longint rx_frames, longint tx_frames, longint host_frames);
    longint model_rx = model.counter[el_ref_model::RX_FRAMES];
    longint model_tx = model.counter[el_ref_model::TX_FRAMES];
    if (model_rx != model_tx + model.dropped)
      el_report::error($sformatf("model accounting: %0d frames in, %0d out, %0d dropped", model_rx,
                                 model_tx, model.dropped));
    if (rx_frames - tx_frames != model.dropped)
      el_report::error($sformatf("block dropped %0d frames (RX_FRAMES %0d, TX_FRAMES %0d), model %0d",
                                 rx_frames - tx_frames, rx_frames, tx_frames, model.dropped));
    if (tx_frames != host_frames)
      el_report::error($sformatf("TX_FRAMES %0d, host received %0d frames", tx_frames, host_frames));
    if (host_frames != received)
      el_report::error($sformatf("host received %0d frames, scoreboard checked %0d", host_frames,
                                 received));
    if (matched != received)
      el_report::error($sformatf("%0d of %0d egress frames matched no expected frame",
                                 received - matched, received));
    if (pending() != 0)
      el_report::error($sformatf("%0d expected frames never left", pending()));
  endfunction

  // Per flow: frames in = frames out + frames dropped.
  function void check_flow_ledger(longint frames_in[string], longint drops_of[string]);
    longint out;
    foreach (frames_in[key]) begin
      out = egress_of.exists(key) ? egress_of[key] : 0;
      if (frames_in[key] != out + drops_of[key])
        el_report::error($sformatf("flow %s: %0d frames in, %0d out, %0d dropped", key,
                                   frames_in[key], out, drops_of[key]));
    end
    foreach (egress_of[key])
      if (!frames_in.exists(key))
        el_report::error($sformatf("flow %s: %0d frames out, none in", key, egress_of[key]));
  endfunction
endclass
