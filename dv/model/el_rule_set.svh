// ============================================================================
// el_rule_set.svh : compiled rule set with actions
// ============================================================================

class el_rule_set;
  el_dfa       dfas  [$];
  logic  [3:0] action[int];

  // Loads dfa0 to dfa(count-1) and the action table written by the rule compiler.
  function bit load(string folder, int count);
    el_dfa dfa;
    dfas.delete();
    for (int index = 0; index < count; index++) begin
      dfa = new();
      if (!dfa.load(folder, index)) return 0;
      dfas.push_back(dfa);
    end
    $readmemh({folder, "/actions.hex"}, action);
    return 1;
  endfunction

  // report 0, drop 1, block 2; other codes act as report
  function int severity(int rule);
    if (!action.exists(rule)) return 0;
    if (action[rule] == 4'd1) return 1;
    if (action[rule] == 4'd2) return 2;
    return 0;
  endfunction
endclass
