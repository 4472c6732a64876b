// ============================================================================
// el_packet.svh : parsed frame fields and classification
// ============================================================================

class el_packet;
  typedef enum int {
    TRACKED_TCP,
    TRACKED_UDP,
    UNINSPECTED,
    ERROR_MAC,
    ERROR_CSUM,
    ERROR_MALFORMED
  } class_t;

  el_frame      frame;
  class_t       kind;
  bit           ipv6;
  bit   [127:0] source;
  bit   [127:0] destination;
  bit   [ 15:0] source_port;
  bit   [ 15:0] destination_port;
  bit   [  7:0] protocol;
  bit   [ 31:0] seq;
  bit   [ 31:0] ack;
  bit   [  7:0] flags;
  int           payload_offset;
  int           payload_length;
  string        key;
  bit           direction;

  localparam bit [7:0] FIN = 8'h01;
  localparam bit [7:0] SYN = 8'h02;
  localparam bit [7:0] RST = 8'h04;
  localparam bit [7:0] ACK = 8'h10;

  local function int byte_at(int position);
    return int'(frame.data[position]);
  endfunction

  local function int word16(int position);
    return (byte_at(position) << 8) | byte_at(position + 1);
  endfunction

  local function int checksum(int start, int length, int initial_sum);
    int sum = initial_sum;
    for (int position = 0; position < length; position += 2)
      sum += (byte_at(start + position) << 8) |
          ((position + 1 < length) ? byte_at(start + position + 1) : 0);
    while ((sum >> 16) != 0) sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  local function bit [127:0] address(int position, int bytes);
    bit [127:0] value = '0;
    for (int index = 0; index < bytes; index++) value = (value << 8) | 128'(byte_at(position + index));
    return value;
  endfunction

  // Classes per the frame processing section of the specification.
  function void parse(el_frame input_frame);
    int length;
    int position;
    int ethertype;
    int tags;
    int l4;
    int l4_length;
    int header_length;
    int next_header;
    int extensions;
    int header_start;
    int header_kind;
    int sum;
    int pseudo;
    frame          = input_frame;
    length         = frame.length();
    kind           = UNINSPECTED;
    payload_offset = 0;
    payload_length = 0;
    flags          = 0;
    seq            = 0;
    ack            = 0;
    key            = "";
    direction      = 0;
    if (frame.error) begin
      kind = ERROR_MAC;
      return;
    end
    if (length < 14 || length > 2048) begin
      kind = ERROR_MALFORMED;
      return;
    end

    // link layer
    position  = 12;
    ethertype = word16(position);
    tags      = 0;
    while ((ethertype == 32'h8100 || ethertype == 32'h88A8) && tags < 2) begin
      if (position + 6 > length) begin
        kind = ERROR_MALFORMED;
        return;
      end
      position += 4;
      ethertype = word16(position);
      tags++;
    end
    position += 2;

    // network layer
    if (ethertype == 32'h0800) begin
      if (position + 20 > length || (byte_at(position) >> 4) != 4) begin
        kind = ERROR_MALFORMED;
        return;
      end
      header_length = (byte_at(position) & 15) * 4;
      l4_length     = word16(position + 2);
      if (header_length < 20 || l4_length < header_length || position + l4_length > length) begin
        kind = ERROR_MALFORMED;
        return;
      end
      if (checksum(position, header_length, 0) != 32'hFFFF) begin
        kind = ERROR_CSUM;
        return;
      end
      if ((word16(position + 6) & 32'h3FFF) != 0) return;
      ipv6        = 0;
      protocol    = 8'(byte_at(position + 9));
      source      = address(position + 12, 4);
      destination = address(position + 16, 4);
      l4          = position + header_length;
      l4_length   = l4_length - header_length;
    end else if (ethertype == 32'h86DD) begin
      if (position + 40 > length || (byte_at(position) >> 4) != 6) begin
        kind = ERROR_MALFORMED;
        return;
      end
      l4_length = word16(position + 4);
      if (position + 40 + l4_length > length) begin
        kind = ERROR_MALFORMED;
        return;
      end
      ipv6        = 1;
      source      = address(position + 8, 16);
      destination = address(position + 24, 16);
      next_header = byte_at(position + 6);
      l4          = position + 40;
      extensions  = 0;
      while (next_header == 0 || next_header == 43 || next_header == 60) begin
        extensions++;
        if (l4_length < 8 || extensions > 4) begin
          kind = ERROR_MALFORMED;
          return;
        end
        header_start  = l4;
        header_kind   = next_header;
        header_length = (byte_at(l4 + 1) + 1) * 8;
        next_header   = byte_at(l4);
        l4 += header_length;
        l4_length -= header_length;
        if (l4_length < 0) begin
          kind = ERROR_MALFORMED;
          return;
        end

        // In transit the final destination is the routing header's last address, the
        // first entry of a segment list, and it names the flow and the checksum (RFC 8200,
        // section 8.1).
        if (header_kind == 43 && byte_at(header_start + 3) != 0 && header_length >= 24) begin
          if (byte_at(header_start + 2) == 0 || byte_at(header_start + 2) == 2)
            destination = address(header_start + header_length - 16, 16);
          else if (byte_at(header_start + 2) == 4) destination = address(header_start + 8, 16);
        end
      end
      if (next_header == 44) return;
      protocol = 8'(next_header);
    end else begin
      return;
    end
    if (protocol != 8'd6 && protocol != 8'd17) return;

    // transport layer
    pseudo = 0;
    for (int index = 0; index < 8; index++) begin
      pseudo += int'(source[index*16+:16]) + int'(destination[index*16+:16]);
    end
    pseudo += int'(protocol) + l4_length;
    if (protocol == 8'd6) begin
      if (l4_length < 20) begin
        kind = ERROR_MALFORMED;
        return;
      end
      header_length = (byte_at(l4 + 12) >> 4) * 4;
      if (header_length < 20 || header_length > l4_length) begin
        kind = ERROR_MALFORMED;
        return;
      end
      sum = checksum(l4, l4_length, pseudo);
      if (sum != 32'hFFFF) begin
        kind = ERROR_CSUM;
        return;
      end
      seq            = {16'(word16(l4 + 4)), 16'(word16(l4 + 6))};
      ack            = {16'(word16(l4 + 8)), 16'(word16(l4 + 10))};
      flags          = 8'(byte_at(l4 + 13));
      payload_offset = l4 + header_length;
      payload_length = l4_length - header_length;
      kind           = TRACKED_TCP;
    end else begin
      if (l4_length < 8 || word16(l4 + 4) < 8 || word16(l4 + 4) > l4_length) begin
        kind = ERROR_MALFORMED;
        return;
      end
      if (!(word16(l4 + 6) == 0 && !ipv6)) begin
        sum = checksum(l4, word16(l4 + 4), pseudo - l4_length + word16(l4 + 4));
        if (sum != 32'hFFFF) begin
          kind = ERROR_CSUM;
          return;
        end
      end
      payload_offset = l4 + 8;
      payload_length = word16(l4 + 4) - 8;
      kind           = TRACKED_UDP;
    end
    source_port      = 16'(word16(l4));
    destination_port = 16'(word16(l4 + 2));

    // canonical key: lower end first, direction 1 when the source is the hi end
    direction = (source > destination) ||
        (source == destination && source_port > destination_port);
    if (direction)
      key = $sformatf("%0d/%0d/%032h/%04h/%032h/%04h", protocol, ipv6, destination,
                      destination_port, source, source_port);
    else
      key = $sformatf("%0d/%0d/%032h/%04h/%032h/%04h", protocol, ipv6, source, source_port,
                      destination, destination_port);
  endfunction

  // canonical key as laid out in the interface specification, section 8.1
  function bit [319:0] key_bits();
    bit [319:0] value = '0;
    if (direction) begin
      value[15:0]    = source_port;
      value[31:16]   = destination_port;
      value[159:32]  = source;
      value[287:160] = destination;
    end else begin
      value[15:0]    = destination_port;
      value[31:16]   = source_port;
      value[159:32]  = destination;
      value[287:160] = source;
    end
    value[295:288] = protocol;
    value[296]     = ipv6;
    return value;
  endfunction

  function bit [31:0] payload_seq();
    return (flags & SYN) != 0 ? seq + 32'd1 : seq;
  endfunction

  function bit [31:0] payload_end();
    return payload_seq() + 32'(payload_length);
  endfunction

  // A FIN takes the sequence number after the payload. SYN and RST segments are
  // never held, so their FIN takes no place in the held ranges.
  function bit fin_place();
    return (flags & (FIN | SYN | RST)) == FIN;
  endfunction

  function byte unsigned payload(int index);
    return frame.data[payload_offset+index];
  endfunction
endclass
