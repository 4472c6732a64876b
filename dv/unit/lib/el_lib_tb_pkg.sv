// ============================================================================
// el_lib_tb_pkg.sv : shared testbench helpers for the shared blocks
// ============================================================================

package el_lib_tb_pkg;

  // Xorshift generator
  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // Percent draw
  function automatic bit chance(ref int unsigned state, input int percent);
    return (next_random(state) % 100) < percent;
  endfunction

  // Draw below a limit
  function automatic longint random_below(ref int unsigned state, input int limit);
    int unsigned value = next_random(state) % limit;
    return longint'(value);
  endfunction

  // AXI test constants, unused by the other tests
  /* verilator lint_off UNUSEDPARAM */
  localparam int AXI_DATA_WIDTH = 256;
  localparam longint AXI_BEAT_BYTES = 32;
  localparam longint AXI_REGION_BYTES = 64'h10_0000;
  /* verilator lint_on UNUSEDPARAM */

  // Memory contents before any write
  function automatic logic [AXI_DATA_WIDTH-1:0] initial_data(input longint beat_address);
    logic        [AXI_DATA_WIDTH-1:0] value;
    int unsigned                      mix;
    mix = 32'h9e37_79b9 ^ int'(beat_address) ^ int'(beat_address >> 32);
    for (int word = 0; word < AXI_DATA_WIDTH / 32; word++) begin
      mix = mix * 32'd1_664_525 + 32'd1_013_904_223;
      value[word*32+:32] = mix;
    end
    return value;
  endfunction

  // One burst with its data
  // Testbench class kept beside its helpers in the package
  /* verilator lint_off DECLFILENAME */
  // Fields are written through handles, which lint does not see
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  class axi_burst;
    int                          tag;
    longint                      address;
    int                          length;
    int                          beat;
    logic   [AXI_DATA_WIDTH-1:0] data    [$];

    function bit overlaps(input longint other_address, input int other_length);
      return (address <= other_address + (longint'(other_length) + 1) * AXI_BEAT_BYTES - 1) &&
          (other_address <= address + (longint'(length) + 1) * AXI_BEAT_BYTES - 1);
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on DECLFILENAME */

endpackage
