// ============================================================================
// el_frame_file.svh : frame record file reader for the MAC driver
// ============================================================================

class el_frame_file;
  localparam logic [31:0] MAGIC = 32'h454C4652;

  el_frame frames[$];

  // Record layout in 128-bit words: header, then the frame bytes in lane order.
  // Header: magic 127:96, flow 95:64, index 63:32, phase 31:24, error 20, port 19:16,
  // length 15:0.
  function bit load(string name);
    el_hex_file      file = new();
    int              position;
    int              length;
    logic    [127:0] header;
    logic    [127:0] value;
    el_frame         frame;
    frames.delete();
    if (!file.load(name)) return 0;
    position = 0;
    while (position < file.word.size()) begin
      header = file.word[position][127:0];
      if (header[127:96] != MAGIC) begin
        el_report::error($sformatf("%s: bad record header at word %0d", name, position));
        return 0;
      end
      length = int'(header[15:0]);
      position++;
      if (length == 0) break;
      frame       = new();
      frame.flow  = header[95:64];
      frame.index = header[63:32];
      frame.phase = int'(header[31:24]);
      frame.error = header[20];
      frame.port  = header[19:16];
      for (int offset = 0; offset < length; offset++) begin
        value = file.word[position+offset/16][127:0];
        frame.data.push_back(value[(offset%16)*8+:8]);
      end
      position += (length + 15) / 16;
      frames.push_back(frame);
    end
    return 1;
  endfunction
endclass
