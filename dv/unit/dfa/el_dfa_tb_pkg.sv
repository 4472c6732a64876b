// ============================================================================
// el_dfa_tb_pkg.sv : reference DFA, streams and jobs for the dFA test
// ============================================================================

package el_dfa_tb_pkg;

  // Classes of one testbench share its package file; fields are filled in
  // by the testbench as it needs them
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Hex files
  // ==========================================================================
  function automatic void read_hex(input string path, ref int values[$]);
    int fd;
    int count;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    values.delete();
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h\n", value);
      if (count == 1) begin
        values.push_back(value);
      end else begin
        break;
      end
    end
    $fclose(fd);
  endfunction

  function automatic void read_words(input string path, ref logic [255:0] values[$]);
    int           fd;
    int           count;
    logic [255:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    values.delete();
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h\n", value);
      if (count == 1) begin
        values.push_back(value);
      end else begin
        break;
      end
    end
    $fclose(fd);
  endfunction

  // ==========================================================================
  // Uncompressed DFA as the compiler writes it
  // ==========================================================================
  class dfa_ref;
    int next_state[$];
    int state_info[$];
    int match_rule[$];
    int entry[$];
    int ident_state[int];

    function void load(string folder, int number);
      read_hex($sformatf("%s/dfa%0d_next.hex", folder, number), next_state);
      read_hex($sformatf("%s/dfa%0d_state.hex", folder, number), state_info);
      read_hex($sformatf("%s/dfa%0d_match.hex", folder, number), match_rule);
      read_hex($sformatf("%s/dfa%0d_entry.hex", folder, number), entry);
    endfunction

    function int states();
      return entry.size();
    endfunction

    function int step(int state, int character);
      return next_state[state*256+character];
    endfunction

    function int match_count(int state);
      return (state_info[state] >> 16) & 32'h7fff;
    endfunction

    function int match_offset(int state);
      return state_info[state] & 32'hffff;
    endfunction
  endclass

  // ==========================================================================
  // Expected results
  // ==========================================================================
  typedef struct {
    int rule;
    int soff;
    int pkt;
    int job;
  } exp_match_t;

  typedef struct {
    int tag;
    int pkt;
    int state;
    int epoch;
    int job;
  } exp_end_t;

  // ==========================================================================
  // Scan stream: one flow, direction and DFA
  // ==========================================================================
  class stream_t;
    int         flow;
    int         dir;
    int         dfa;
    int         gen;
    int         epoch;
    int         engine;
    int         ref_state;
    int         end_state;
    int         end_epoch;
    bit         ctx_valid;
    int         ctx_addr;
    int         ctx_gen;
    int         ctx_epoch;
    exp_match_t exp_matches[$];
    exp_end_t   exp_ends   [$];
    int         ended;
    int         leaves;
  endclass

  // ==========================================================================
  // Job as the dispatcher forms it
  // ==========================================================================
  class job_t;
    stream_t stream;
    int      id;
    int      pkt;
    int      off;
    int      len;
    int      soff;
    bit      restart;
    int      epoch;
    int      tag;
  endclass

  // ==========================================================================
  // Packet held in the buffer model
  // ==========================================================================
  class packet_t;
    int cells[$];
    int jobs_left;
  endclass

  // ==========================================================================
  // Flow bound to one engine, with one stream per active DFA
  // ==========================================================================
  class flow_t;
    int      flow;
    int      dir;
    int      gen;
    int      epoch;
    int      engine;
    int      soff;
    int      packets_left;
    bit      restart_next;
    stream_t streams      [$];
  endclass

endpackage
