// ============================================================================
// tb_el_prs_pkg.sv : parser test frame builder and reference parser
// ============================================================================

// The package holds the frame and builder classes of the test
/* verilator lint_off DECLFILENAME */
package tb_el_prs_pkg;

  // ==========================================================================
  // Outcomes
  // ==========================================================================
  typedef enum int {
    OUT_FLOW,
    OUT_UNINSPECTED,
    OUT_ERROR
  } outcome_t;

  typedef enum int {
    WHY_NONE,
    WHY_MAC,
    WHY_MALFORMED,
    WHY_CHECKSUM
  } reason_t;

  localparam int EXT_LIMIT = 4;

  // ==========================================================================
  // Frame and its expected parse
  // ==========================================================================
  class prs_frame;
    // Members are read and written from the testbench module
    /* verilator lint_off UNUSEDSIGNAL */
    /* verilator lint_off UNDRIVEN */
    byte unsigned         data           [$];
    bit                   error;
    bit           [  3:0] port;
    int                   serial;
    // expected
    outcome_t             outcome;
    reason_t              reason;
    bit                   ipv6;
    bit                   udp;
    bit           [127:0] saddr;
    bit           [127:0] daddr;
    bit           [ 15:0] sport;
    bit           [ 15:0] dport;
    bit           [ 31:0] seq;
    bit           [ 31:0] ack;
    bit           [  7:0] flags;
    int                   payload_offset;
    int                   payload_length;
    // assigned by the packet buffer model
    int                   id;
    /* verilator lint_on UNDRIVEN */
    /* verilator lint_on UNUSEDSIGNAL */

    function int length();
      return data.size();
    endfunction

    function int word16(int position);
      return (int'(data[position]) << 8) | int'(data[position+1]);
    endfunction

    function int sum16(int start, int count, int initial_sum);
      int total = initial_sum;
      for (int position = 0; position < count; position += 2) begin
        total += (int'(data[start+position]) << 8) |
            ((position + 1 < count) ? int'(data[start+position+1]) : 0);
      end
      while ((total >> 16) != 0) total = (total & 'hFFFF) + (total >> 16);
      return total;
    endfunction

    function bit [127:0] address(int position, int count);
      bit [127:0] value = '0;
      for (int index = 0; index < count; index++) value = (value << 8) | 128'(data[position+index]);
      return value;
    endfunction

    local function void classify(outcome_t kind, reason_t why);
      outcome = kind;
      reason  = why;
    endfunction

    // Sequential parse of the whole frame
    function void parse();
      int total;
      int position;
      int ethertype;
      int tags;
      int l3;
      int l3_end;
      int next;
      int next_type;
      int header;
      int ext_count;
      int pseudo;
      int udp_length;
      bit final_set;
      bit [127:0] final_destination;
      total = data.size();
      outcome = OUT_UNINSPECTED;
      reason = WHY_NONE;
      ipv6 = 0;
      udp = 0;
      saddr = '0;
      daddr = '0;
      sport = 0;
      dport = 0;
      seq = 0;
      ack = 0;
      flags = 0;
      payload_offset = 0;
      payload_length = 0;

      if (error) begin
        classify(OUT_ERROR, WHY_MAC);
        return;
      end
      if (total < 14 || total > 2048) begin
        classify(OUT_ERROR, WHY_MALFORMED);
        return;
      end

      // link layer
      position  = 12;
      ethertype = word16(12);
      tags      = 0;
      while ((ethertype == 'h8100 || ethertype == 'h88A8) && tags < 2) begin
        if (position + 6 > total) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        position += 4;
        ethertype = word16(position);
        tags++;
      end
      l3 = position + 2;

      // network layer
      if (ethertype == 'h0800) begin
        if (l3 + 20 > total || (data[l3] >> 4) != 4) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        header = (int'(data[l3]) & 15) * 4;
        l3_end = l3 + word16(l3 + 2);
        if (header < 20 || word16(l3 + 2) < header || l3_end > total) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        if (sum16(l3, header, 0) != 'hFFFF) begin
          classify(OUT_ERROR, WHY_CHECKSUM);
          return;
        end
        saddr = address(l3 + 12, 4);
        daddr = address(l3 + 16, 4);
        if ((word16(l3 + 6) & 'h3FFF) != 0) return;
        next = l3 + header;
        next_type = int'(data[l3+9]);
      end else if (ethertype == 'h86DD) begin
        if (l3 + 40 > total || (data[l3] >> 4) != 6) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        l3_end = l3 + 40 + word16(l3 + 4);
        if (l3_end > total) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        ipv6 = 1;
        saddr = address(l3 + 8, 16);
        daddr = address(l3 + 24, 16);
        next = l3 + 40;
        next_type = int'(data[l3+6]);
        ext_count = 0;
        final_set = 0;
        final_destination = '0;
        while (next_type == 0 || next_type == 43 || next_type == 60) begin
          if (ext_count == EXT_LIMIT || next + 8 > l3_end) begin
            classify(OUT_ERROR, WHY_MALFORMED);
            return;
          end
          // RFC 8200 section 8.1: behind a routing header with segments left
          // the pseudo-header holds the final destination, the first address
          // of a type 2 or type 4 header. Other types are not read.
          if (next_type == 43 && data[next+3] != 0) begin
            if ((data[next+2] == 2 || data[next+2] == 4) && data[next+1] >= 2) begin
              final_set = 1;
              final_destination = address(next + 8, 16);
            end else begin
              classify(OUT_ERROR, WHY_MALFORMED);
              return;
            end
          end
          header = (int'(data[next+1]) + 1) * 8;
          next_type = int'(data[next]);
          next += header;
          ext_count++;
          if (next > l3_end) begin
            classify(OUT_ERROR, WHY_MALFORMED);
            return;
          end
        end
        if (final_set) daddr = final_destination;
        if (next_type == 44) return;
      end else begin
        return;
      end
      if (next_type != 6 && next_type != 17) return;

      // transport layer
      pseudo = 0;
      for (int index = 0; index < 8; index++) begin
        pseudo += int'(saddr[index*16+:16]) + int'(daddr[index*16+:16]);
      end
      udp = (next_type == 17);
      if (!udp) begin
        if (next + 20 > l3_end) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        header = (int'(data[next+12]) >> 4) * 4;
        if (header < 20 || next + header > l3_end) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        if (sum16(next, l3_end - next, pseudo + 6 + (l3_end - next)) != 'hFFFF) begin
          classify(OUT_ERROR, WHY_CHECKSUM);
          return;
        end
        seq = {16'(word16(next + 4)), 16'(word16(next + 6))};
        ack = {16'(word16(next + 8)), 16'(word16(next + 10))};
        flags = data[next+13];
        payload_offset = next + header;
        payload_length = l3_end - payload_offset;
      end else begin
        if (next + 8 > l3_end) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        udp_length = word16(next + 4);
        if (udp_length < 8 || udp_length > l3_end - next) begin
          classify(OUT_ERROR, WHY_MALFORMED);
          return;
        end
        if (!(word16(next + 6) == 0 && !ipv6)) begin
          if (sum16(next, udp_length, pseudo + 17 + udp_length) != 'hFFFF) begin
            classify(OUT_ERROR, WHY_CHECKSUM);
            return;
          end
        end
        payload_offset = next + 8;
        payload_length = udp_length - 8;
      end
      sport = 16'(word16(next));
      dport = 16'(word16(next + 2));
      classify(OUT_FLOW, WHY_NONE);
    endfunction
  endclass

  // ==========================================================================
  // Frame builder
  // ==========================================================================
  typedef enum int {
    L3_NONE,
    L3_IPV4,
    L3_IPV6
  } l3_kind_t;

  typedef enum int {
    L4_TCP,
    L4_UDP,
    L4_OTHER
  } l4_kind_t;

  typedef enum int {
    BAD_NONE,
    BAD_IP_CSUM,
    BAD_L4_CSUM,
    BAD_PAYLOAD,
    BAD_TRUNCATE,
    BAD_MAC,
    BAD_IHL,
    BAD_VERSION,
    BAD_DOFF,
    BAD_UDP_LEN,
    BAD_IP_LEN,
    BAD_COUNT
  } bad_t;

  class prs_builder;
    int             tags;
    l3_kind_t       l3;
    int             v4_options;
    int             ext_types   [$];
    bit             fragment;
    l4_kind_t       l4;
    int             tcp_options;
    int             payload;
    int             udp_trailer;
    bit             udp_zero;
    bad_t           bad;
    bit       [7:0] tcp_flags;
    // Routing headers in order of the 43 entries of ext_types; an entry
    // without a type here is written as type 0 with segments left 0.
    int             route_type  [$];
    int             route_left  [$];
    bit             route_short;
    // checksum over the IPv6 destination instead of the final destination
    bit             csum_header_destination;
    // IPv4 with ext_types written after the header, the first as protocol
    bit             v4_ext;

    function new();
      tags        = 0;
      l3          = L3_IPV4;
      v4_options  = 0;
      fragment    = 0;
      l4          = L4_TCP;
      tcp_options = 0;
      payload     = 0;
      udp_trailer = 0;
      udp_zero    = 0;
      bad         = BAD_NONE;
      tcp_flags   = 8'h18;
      route_short = 0;
      csum_header_destination = 0;
      v4_ext      = 0;
    endfunction

    // One routing header. Its final destination is returned when the
    // segments left are above 0 and the type is 2 or 4.
    local function bit put_route(ref byte unsigned data[$], input bit [7:0] next_type, input int kind,
                                 input int left, input int l3_start,
                                 output bit [127:0] destination);
      int count;
      int start;
      bit [127:0] address;
      count = (kind == 4) ? left + 1 + $urandom_range(0, 1) : (kind == 2) ? 1 :
          $urandom_range(1, 3);
      if (route_short) count = 0;
      data.push_back(next_type);
      data.push_back(8'(2 * count));
      data.push_back(8'(kind));
      data.push_back(8'(left));
      if (kind == 4) begin
        data.push_back(8'(count > 0 ? count - 1 : 0));
        data.push_back(8'h00);
        put16(data, $urandom);
      end else begin
        put16(data, 0);
        put16(data, 0);
      end
      start = data.size();
      destination = '0;
      for (int entry = 0; entry < count; entry++) begin
        address = '0;
        for (int index = 0; index < 16; index++) begin
          address = (address << 8) | 128'($urandom_range(255));
          data.push_back(address[7:0]);
        end
        if (entry == 0) destination = address;
        // the active segment of a segment routing header is the IPv6 destination
        if (kind == 4 && entry == left) begin
          for (int index = 0; index < 16; index++) data[l3_start+24+index] = data[start+16*entry+index];
        end
      end
      return (left != 0) && (kind == 2 || kind == 4) && !route_short;
    endfunction

    // Extension headers of ext_types, the last followed by last_type
    local function void put_ext(ref byte unsigned data[$], input int l3_start,
                                input bit [7:0] last_type, output bit final_set,
                                output bit [127:0] final_destination);
      int route_index = 0;
      bit [7:0] next_type;
      bit [127:0] route_destination;
      final_set = 0;
      final_destination = '0;
      foreach (ext_types[index]) begin
        int length_units = $urandom_range(0, 2);
        next_type = (index + 1 < ext_types.size()) ? 8'(ext_types[index+1]) : last_type;
        if (ext_types[index] == 43 && route_index < route_type.size()) begin
          if (put_route(data, next_type, route_type[route_index], route_left[route_index],
                        l3_start, route_destination)) begin
            final_set = 1;
            final_destination = route_destination;
          end
          route_index++;
        end else begin
          data.push_back(next_type);
          data.push_back(8'(length_units));
          repeat ((length_units + 1) * 8 - 2) data.push_back(8'h00);
        end
      end
    endfunction

    local function void put16(ref byte unsigned data[$], input int value);
      data.push_back(8'(value >> 8));
      data.push_back(8'(value));
    endfunction

    local function void put_random(ref byte unsigned data[$], input int count);
      repeat (count) data.push_back(8'($urandom));
    endfunction

    local function int sum_range(ref byte unsigned data[$], input int start, input int count);
      int total = 0;
      for (int position = 0; position < count; position += 2) begin
        total += (int'(data[start+position]) << 8) |
            ((position + 1 < count) ? int'(data[start+position+1]) : 0);
      end
      return total;
    endfunction

    local function int fold(int total);
      while ((total >> 16) != 0) total = (total & 'hFFFF) + (total >> 16);
      return total;
    endfunction

    function prs_frame build();
      prs_frame           frame = new();
      byte unsigned       data          [$];
      int                 l3_start;
      int                 l4_start;
      int                 l4_length;
      int                 csum_at;
      int                 pseudo;
      bit           [7:0] next_type;
      int                 value;
      int                 proto;
      int                 cut;
      bit                 final_set;
      bit         [127:0] final_destination;

      final_set = 0;
      final_destination = '0;
      put_random(data, 12);
      for (int tag = 0; tag < tags; tag++) begin
        put16(data, ($urandom_range(1) == 0) ? 'h8100 : 'h88A8);
        put16(data, $urandom);
      end
      case (l3)
        L3_IPV4: put16(data, 'h0800);
        L3_IPV6: put16(data, 'h86DD);
        default: put16(data, ($urandom_range(1) == 0) ? 'h0806 : 'h88CC);
      endcase
      l3_start = data.size();

      proto = (l4 == L4_TCP) ? 6 : (l4 == L4_UDP) ? 17 : 1;
      if (l3 == L3_IPV4) begin
        data.push_back(8'h40 | 8'((bad == BAD_IHL) ? 4 : 5 + v4_options / 4));
        data.push_back(8'h00);
        put16(data, 0);
        put16(data, $urandom);
        put16(data, fragment ? (($urandom_range(1) == 0) ? 'h2000 : 'h0000 | $urandom_range(
              1, 'h1FFF)) : 'h4000);
        data.push_back(8'd64);
        data.push_back(8'((v4_ext && ext_types.size() > 0) ? ext_types[0] : proto));
        put16(data, 0);
        put_random(data, 8);
        repeat (v4_options) data.push_back(8'h01);
        if (v4_ext) put_ext(data, l3_start, 8'(proto), final_set, final_destination);
      end else if (l3 == L3_IPV6) begin
        data.push_back(8'h60);
        put_random(data, 3);
        put16(data, 0);
        next_type = 8'(ext_types.size() > 0 ? ext_types[0] : (fragment ? 44 : proto));
        data.push_back(next_type);
        data.push_back(8'd64);
        put_random(data, 32);
        put_ext(data, l3_start, fragment ? 8'd44 : 8'(proto), final_set, final_destination);
        if (fragment) begin
          data.push_back(8'(proto));
          data.push_back(8'h00);
          put16(data, $urandom_range(1, 'hFFFF) & 'hFFF9);
          put_random(data, 4);
        end
      end

      // transport
      l4_start = data.size();
      csum_at  = -1;
      if (l3 != L3_NONE && l4 == L4_TCP) begin
        put16(data, $urandom);
        put16(data, $urandom);
        put16(data, $urandom);
        put16(data, $urandom);
        put16(data, $urandom);
        put16(data, $urandom);
        data.push_back(8'(((bad == BAD_DOFF) ? 4 : 5 + tcp_options / 4) << 4));
        data.push_back(tcp_flags);
        put16(data, $urandom);
        csum_at = data.size();
        put16(data, 0);
        put16(data, 0);
        repeat (tcp_options) data.push_back(8'h01);
        put_random(data, payload);
      end else if (l3 != L3_NONE && l4 == L4_UDP) begin
        put16(data, $urandom);
        put16(data, $urandom);
        value = 8 + payload;
        put16(data, (bad == BAD_UDP_LEN) ? (($urandom_range(1
              ) == 0) ? 7 : value + udp_trailer + 2) : value);
        csum_at = data.size();
        put16(data, 0);
        put_random(data, payload + udp_trailer);
      end else begin
        put_random(data, payload + 8);
      end
      l4_length = data.size() - l4_start;

      // lengths and checksums
      if (l3 == L3_IPV4) begin
        value = data.size() - l3_start + ((bad == BAD_IP_LEN) ? $urandom_range(1, 40) : 0);
        data[l3_start+2] = 8'(value >> 8);
        data[l3_start+3] = 8'(value);
      end else if (l3 == L3_IPV6) begin
        value = data.size() - l3_start - 40 + ((bad == BAD_IP_LEN) ? $urandom_range(1, 40) : 0);
        data[l3_start+4] = 8'(value >> 8);
        data[l3_start+5] = 8'(value);
      end
      if (csum_at >= 0 && !(l4 == L4_UDP && udp_zero && l3 == L3_IPV4)) begin
        if (l3 == L3_IPV4) begin
          pseudo = sum_range(data, l3_start + 12, 8);
        end else if (final_set && !csum_header_destination) begin
          pseudo = sum_range(data, l3_start + 8, 16);
          for (int index = 0; index < 8; index++) pseudo += int'(final_destination[index*16+:16]);
        end else begin
          pseudo = sum_range(data, l3_start + 8, 32);
        end
        if (l4 == L4_UDP) begin
          value = (bad == BAD_UDP_LEN) ? l4_length : 8 + payload;
          pseudo += proto + value;
          value = ~fold(pseudo + sum_range(data, l4_start, value)) & 'hFFFF;
          if (value == 0) value = 'hFFFF;
        end else begin
          pseudo += proto + l4_length;
          value = ~fold(pseudo + sum_range(data, l4_start, l4_length)) & 'hFFFF;
        end
        data[csum_at]   = 8'(value >> 8);
        data[csum_at+1] = 8'(value);
      end
      if (l3 == L3_IPV4) begin
        value = ~fold(sum_range(data, l3_start, 20 + v4_options)) & 'hFFFF;
        data[l3_start+10] = 8'(value >> 8);
        data[l3_start+11] = 8'(value);
      end

      // damage
      case (bad)
        BAD_IP_CSUM: if (l3 == L3_IPV4) data[l3_start+10] ^= 8'h01;
        BAD_L4_CSUM: if (csum_at >= 0) data[csum_at] ^= 8'h40;
        BAD_PAYLOAD: if (data.size() > l4_start + 20) data[data.size()-1] ^= 8'h80;
        BAD_VERSION: data[l3_start] ^= 8'h80;
        default: ;
      endcase

      // pad to the minimum frame
      while (data.size() < 60) data.push_back(8'h00);
      if (bad == BAD_TRUNCATE) begin
        cut = $urandom_range(1, data.size() - 1);
        while (data.size() > cut) void'(data.pop_back());
      end

      frame.data  = data;
      frame.error = (bad == BAD_MAC);
      frame.port  = 4'($urandom);
      frame.parse();
      return frame;
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
