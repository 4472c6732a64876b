// ============================================================================
// el_dfa.svh : uncompressed DFA tables from the rule compiler
// ============================================================================

class el_dfa;
  logic [15:0] next_state[int];
  logic [31:0] state_info[int];
  logic [11:0] match_rule[int];
  int          states;

  function bit load(string folder, int index);
    string prefix = $sformatf("%s/dfa%0d_", folder, index);
    $readmemh({prefix, "next.hex"}, next_state);
    $readmemh({prefix, "state.hex"}, state_info);
    $readmemh({prefix, "match.hex"}, match_rule);
    states = state_info.num();
    if (states == 0 || next_state.num() != states * 256) begin
      el_report::error($sformatf("DFA %0d tables in %s are missing or inconsistent", index, folder));
      return 0;
    end
    return 1;
  endfunction

  function int step(int state, byte unsigned character);
    return int'(next_state[state*256+int'(character)]);
  endfunction

  // rule ids the state accepts, ascending
  function void accepts(int state, ref int rules[$]);
    logic [31:0] info = state_info[state];
    rules.delete();
    if (!info[31]) return;
    for (int entry = 0; entry < int'(info[30:16]); entry++)
      rules.push_back(int'(match_rule[int'(info[15:0])+entry]));
  endfunction
endclass
