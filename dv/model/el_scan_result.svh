// ============================================================================
// el_scan_result.svh : matches found in one frame's bytes
// ============================================================================

class el_scan_result;
  bit [31:0] offset  [$];
  int        dfa     [$];
  int        rule    [$];
  int        severity;

  function new();
    severity = 0;
  endfunction

  function void add(bit [31:0] match_offset, int match_dfa, int match_rule, int match_severity);
    offset.push_back(match_offset);
    dfa.push_back(match_dfa);
    rule.push_back(match_rule);
    if (match_severity > severity) severity = match_severity;
  endfunction

  local function bit precedes(int first, int second);
    int gap = int'(offset[first] - offset[second]);
    if (gap != 0) return gap < 0;
    if (dfa[first] != dfa[second]) return dfa[first] < dfa[second];
    return rule[first] < rule[second];
  endfunction

  // stream offset, then DFA index, then rule id
  function void sort();
    int        best;
    bit [31:0] swap_offset;
    int        swap_value;
    for (int outer = 0; outer < offset.size(); outer++) begin
      best = outer;
      for (int inner = outer + 1; inner < offset.size(); inner++)
        if (precedes(inner, best)) best = inner;
      if (best != outer) begin
        swap_offset   = offset[outer];
        offset[outer] = offset[best];
        offset[best]  = swap_offset;
        swap_value    = dfa[outer];
        dfa[outer]    = dfa[best];
        dfa[best]     = swap_value;
        swap_value    = rule[outer];
        rule[outer]   = rule[best];
        rule[best]    = swap_value;
      end
    end
  endfunction
endclass
