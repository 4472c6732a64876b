// ============================================================================
// el_selftest_model.sv : reference model against Python re matches
// ============================================================================

module el_selftest_model;
  import el_tb_pkg::*;
  import el_model_pkg::*;

  initial begin
    static el_rule_set   rules = new();
    static el_frame_file trace = new();
    el_ref_model         model;
    string               folder;
    string               frames;
    string               expected_name;
    string               line;
    string               expected [$];
    string               seen     [$];
    int                  dfas;
    int                  handle;
    longint              egress;

    el_report::test_name = "selftest-model";
    if (!$value$plusargs("rules=%s", folder)) folder = "build/tb/rules_basic";
    if (!$value$plusargs("dfas=%d", dfas)) dfas = 2;
    if (!$value$plusargs("frames=%s", frames)) frames = "dv/tests/cases/traces/inorder.hex";
    if (!$value$plusargs("matches=%s", expected_name)) expected_name = "build/tb/inorder.matches";
    if (!rules.load(folder, dfas)) el_report::finish();
    if (!trace.load(frames)) el_report::error({"cannot read ", frames});
    model = new(rules);
    foreach (trace.frames[index]) model.process(trace.frames[index]);

    // every frame leaves or is dropped
    egress = longint'(model.unordered.size());
    foreach (model.expected[key]) egress += longint'(model.expected[key].frames.size());
    el_report::check(egress + model.dropped == longint'(trace.frames.size()),
                     $sformatf("frames in %0d, out %0d, dropped %0d", trace.frames.size(), egress,
                               model.dropped));

    // matches against the independent list
    handle = $fopen(expected_name, "r");
    if (handle == 0) el_report::error({"cannot read ", expected_name});
    else begin
      while ($fgets(line, handle) > 0) expected.push_back(line.substr(0, line.len() - 2));
      $fclose(handle);
    end
    seen = model.match_log;
    seen.sort();
    expected.sort();
    el_report::check(expected.size() > 0, "no expected match: the trace plants none");
    el_report::check(seen.size() == expected.size(),
                     $sformatf("model found %0d matches, re found %0d", seen.size(),
                               expected.size()));
    for (int index = 0; index < seen.size() && index < expected.size(); index++)
      if (seen[index] != expected[index])
        el_report::error($sformatf("match %0d: model '%s' re '%s'", index, seen[index],
                                   expected[index]));
    el_report::note($sformatf("%0d frames, %0d matches, %0d flows inserted, %0d dropped",
                              trace.frames.size(), seen.size(),
                              model.counter[el_ref_model::FLOW_INSERT], model.dropped));
    el_report::finish();
  end
endmodule
