// ============================================================================
// el_scoreboard.svh : egress frames, events and counters against the model
// ============================================================================

class el_scoreboard;
  el_ref_model model;
  longint      matched;
  longint      received;
  string       slot_of_key [string];

  function new(el_ref_model expected_model);
    model    = expected_model;
    matched  = 0;
    received = 0;
  endfunction

  function longint pending();
    longint count = longint'(model.unordered.size());
    foreach (model.expected[key]) count += longint'(model.expected[key].frames.size());
    return count;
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
        matched++;
        return;
      end
      foreach (model.expected[packet.key].frames[index]) begin
        if (model.expected[packet.key].frames[index].same(frame)) begin
          el_report::error($sformatf(
                           "flow order: %s left ahead of %0d earlier frames of its flow, expected %s",
                           frame.describe(), index, head.describe()));
          model.expected[packet.key].frames.delete(index);
          return;
        end
      end
    end
    foreach (model.unordered[index]) begin
      if (model.unordered[index].same(frame)) begin
        model.unordered.delete(index);
        matched++;
        return;
      end
    end
    el_report::error($sformatf("unexpected egress %s (dropped, duplicated or altered)",
                               frame.describe()));
  endfunction

  function void check_drained();
    foreach (model.expected[key])
      foreach (model.expected[key].frames[index])
        el_report::error($sformatf("missing egress %s", model.expected[key].frames[index].describe()));
    foreach (model.unordered[index])
      el_report::error($sformatf("missing unordered egress %s", model.unordered[index].describe()));
  endfunction

  // Frames the model expected but a block reset lost are forgiven.
  function void forget_pending();
    foreach (model.expected[key]) model.expected[key].frames.delete();
    model.unordered.delete();
  endfunction

  // Ring records against the model's events; slots must stay constant per flow.
  function void check_events(el_event seen[$]);
    string expected_signatures[$];
    string seen_signatures    [$];
    foreach (model.events[index]) expected_signatures.push_back(model.events[index].signature());
    foreach (seen[index]) seen_signatures.push_back(seen[index].signature());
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
endclass
