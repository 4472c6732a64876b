// ============================================================================
// el_frame.svh : Ethernet frame with stream sideband
// ============================================================================

class el_frame;
  byte unsigned data  [$];
  bit    [ 3:0] port;
  bit           error;
  int unsigned  flow;
  int unsigned  index;
  int           phase;
  longint       first_cycle;
  longint       last_cycle;

  function new();
    port        = 0;
    error       = 0;
    flow        = 0;
    index       = 0;
    phase       = 0;
    first_cycle = 0;
    last_cycle  = 0;
  endfunction

  function int length();
    return data.size();
  endfunction

  function int beats();
    return (data.size() + 15) / 16;
  endfunction

  // beat in lane order, byte 0 in bits 7:0
  function void beat(int number, output logic [127:0] tdata, output logic [15:0] tkeep);
    int position;
    tdata = '0;
    tkeep = '0;
    for (int lane = 0; lane < 16; lane++) begin
      position = number * 16 + lane;
      if (position < data.size()) begin
        tdata[lane*8+:8] = data[position];
        tkeep[lane]      = 1'b1;
      end
    end
  endfunction

  function bit same(el_frame other);
    if (other.data.size() != data.size()) return 0;
    if (other.port != port || other.error != error) return 0;
    foreach (data[position]) if (data[position] != other.data[position]) return 0;
    return 1;
  endfunction

  function el_frame copy();
    el_frame duplicate = new();
    duplicate.data  = data;
    duplicate.port  = port;
    duplicate.error = error;
    duplicate.flow  = flow;
    duplicate.index = index;
    duplicate.phase = phase;
    return duplicate;
  endfunction

  function string describe();
    string text;
    text = $sformatf("frame %0d flow %0d port %0d error %0d length %0d", index, flow, port, error,
                     data.size());
    for (int position = 0; position < data.size() && position < 16; position++)
      text = {text, $sformatf("%s%02x", position == 0 ? " [" : " ", data[position])};
    if (data.size() > 0) text = {text, data.size() > 16 ? " ...]" : "]"};
    return text;
  endfunction

  // first position where two frames differ, or -1
  function int first_difference(el_frame other);
    int shorter = data.size() < other.data.size() ? data.size() : other.data.size();
    for (int position = 0; position < shorter; position++)
      if (data[position] != other.data[position]) return position;
    if (data.size() != other.data.size()) return shorter;
    return -1;
  endfunction
endclass
