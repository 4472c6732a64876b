// ============================================================================
// el_dram_model.svh : sparse AXI4 DRAM with latency and reordering
// ============================================================================

class el_dram_model;
  localparam bit [1:0] OKAY   = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // ID bits above the client's own tag
  localparam int CLIENT_LSB = 6;

  virtual el_axi_if vif;

  // behaviour
  int                 latency;
  int                 jitter;
  int                 ready_percent;
  int                 valid_percent;
  bit                 interleave;
  bit                 require_aligned;
  int                 error_percent;
  int                 w_buffer_limit;

  // storage
  logic     [255:0]   memory          [longint unsigned];

  // statistics
  longint             cycle;
  longint             reads;
  longint             writes;
  longint             read_beats;
  longint             write_beats;
  longint             reordered;
  longint             slverr_count;
  longint             slverr_beats;
  // error responses chosen, counted before they are sent
  longint             slverr_chosen;
  longint             dropped;
  longint             protocol_errors;
  longint             hazards;
  int                 outstanding_peak;
  longint             client_reads    [8];
  longint             client_writes   [8];

  el_dram_error       errors          [$];

  // cycles of the committed writes that touch the watched byte range
  bit       [ 39:0]   watch_low;
  bit       [ 39:0]   watch_high;
  bit                 watch_armed;
  longint             watch_cycles    [$];
  local el_dram_burst aw_queue        [$];
  local logic [255:0] w_data          [$];
  local logic         w_last          [$];
  local logic [ 31:0] w_strobe        [$];
  local el_dram_burst b_pending       [$];
  local el_dram_burst r_pending       [$];
  local el_dram_burst b_current;
  local el_dram_burst r_current;
  local longint       order_counter;

  // previous-cycle stall state for the stability rules
  local bit           aw_held;
  local bit           w_held;
  local bit           ar_held;
  local logic [63:0]  aw_held_value;
  local logic [255:0] w_held_data;
  local logic [32:0]  w_held_side;
  local logic [63:0]  ar_held_value;

  function new(virtual el_axi_if bus);
    this.vif        = bus;
    latency         = 60;
    jitter          = 0;
    ready_percent   = 80;
    valid_percent   = 80;
    interleave      = 0;
    require_aligned = 1;
    error_percent   = 0;
    w_buffer_limit  = 512;
    cycle           = 0;
    reads           = 0;
    writes          = 0;
    read_beats      = 0;
    write_beats     = 0;
    reordered       = 0;
    slverr_count    = 0;
    slverr_beats    = 0;
    slverr_chosen   = 0;
    dropped         = 0;
    protocol_errors = 0;
    hazards         = 0;
    outstanding_peak = 0;
    order_counter   = 0;
    watch_low       = '0;
    watch_high      = '0;
    watch_armed     = 0;
    foreach (client_reads[client]) begin
      client_reads[client]  = 0;
      client_writes[client] = 0;
    end
    b_current = null;
    r_current = null;
    aw_held   = 0;
    w_held    = 0;
    ar_held   = 0;
  endfunction

  // ==========================================================================
  // Backdoor
  // ==========================================================================

  function logic [255:0] peek(bit [39:0] byte_address);
    longint unsigned index = 64'(byte_address >> 5);
    if (memory.exists(index)) return memory[index];
    return '0;
  endfunction

  function void poke(bit [39:0] byte_address, logic [255:0] value);
    memory[64'(byte_address>>5)] = value;
  endfunction

  function byte unsigned peek_byte(bit [39:0] byte_address);
    logic [255:0] value = peek(byte_address);
    return value[{byte_address[4:0], 3'b000}+:8];
  endfunction

  function int unsigned peek_word32(bit [39:0] byte_address);
    int unsigned value = 0;
    for (int position = 3; position >= 0; position--)
      value = (value << 8) | 32'(peek_byte(byte_address + 40'(position)));
    return value;
  endfunction

  // Loads a $readmemh image of 256-bit words; word addresses in the file are relative to base.
  function bit load_image(string name, bit [39:0] base);
    el_hex_file file = new();
    if (!file.load(name)) begin
      el_report::error($sformatf("cannot read image %s", name));
      return 0;
    end
    foreach (file.word[position]) poke(base + 40'(file.address[position] * 32), file.word[position]);
    return 1;
  endfunction

  // Next bursts touching [low, high] answer SLVERR, count times.
  function void inject_error(bit [39:0] low, bit [39:0] high, bit write, int count);
    el_dram_error entry = new();
    entry.low      = low;
    entry.high     = high;
    entry.write    = write;
    entry.count    = count;
    entry.strobe   = '0;
    entry.data_bit = -1;
    entry.pass     = 0;
    entry.passed   = 0;
    errors.push_back(entry);
  endfunction

  // Next one-beat writes into [low, high] with exactly the given strobe answer
  // SLVERR, count times, except the first pass of them that have data_bit set.
  // These are decided once the write data is in.
  function el_dram_error inject_strobe_error(bit [39:0] low, bit [39:0] high, bit [31:0] strobe,
                                             int data_bit, int pass, int count);
    el_dram_error entry = new();
    entry.low      = low;
    entry.high     = high;
    entry.write    = 1;
    entry.count    = count;
    entry.strobe   = strobe;
    entry.data_bit = data_bit;
    entry.pass     = pass;
    entry.passed   = 0;
    errors.push_back(entry);
    return entry;
  endfunction

  // injected errors not yet answered
  function int errors_armed();
    int count = 0;
    foreach (errors[position]) count += errors[position].count;
    return count;
  endfunction

  function int outstanding();
    return aw_queue.size() + b_pending.size() + r_pending.size() + (b_current != null) +
        (r_current != null);
  endfunction

  // open transactions by channel state, for hang reports
  function string describe();
    string text = $sformatf("%0d write bursts without all data, %0d write responses, %0d read bursts",
                            aw_queue.size(), b_pending.size() + (b_current != null),
                            r_pending.size() + (r_current != null));
    if (b_current != null) text = {text, $sformatf(", bvalid held for id %h", b_current.id)};
    if (r_current != null) text = {text, $sformatf(", rvalid held for id %h", r_current.id)};
    foreach (aw_queue[position])
      text = {text, $sformatf(", aw id %h address %h %0d of %0d beats", aw_queue[position].id,
                              aw_queue[position].address, aw_queue[position].data.size(),
                              aw_queue[position].beats)};
    return text;
  endfunction

  local function longint delay_jitter();
    int unsigned extra = jitter > 0 ? $urandom_range(jitter) : 0;
    return longint'(extra);
  endfunction

  // ==========================================================================
  // Rules
  // ==========================================================================

  local function void protocol_error(string text);
    protocol_errors++;
    el_report::error({"axi: ", text});
  endfunction

  local function void check_address(string channel, bit [39:0] address, int beats, bit [2:0] size,
                                     bit [1:0] burst);
    if (size != 3'd5) protocol_error($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) protocol_error($sformatf("%s burst type %0d", channel, burst));
    if (require_aligned && address[4:0] != 0)
      protocol_error($sformatf("%s address %h unaligned", channel, address));
    if ((address & 40'hFFF) + 40'(beats) * 32 > 40'h1000)
      protocol_error($sformatf("%s address %h length %0d crosses 4 KiB", channel, address, beats));
  endfunction

  local function bit [1:0] choose_response(bit [39:0] address, int beats, bit write);
    bit [39:0] last = address + 40'(beats * 32 - 1);
    foreach (errors[position]) begin
      if (errors[position].write == write && errors[position].count > 0 &&
          errors[position].strobe == '0 &&
          !(last < errors[position].low || address > errors[position].high)) begin
        errors[position].count--;
        slverr_chosen++;
        return SLVERR;
      end
    end
    if (error_percent > 0 && $urandom_range(99) < error_percent) begin
      slverr_chosen++;
      return SLVERR;
    end
    return OKAY;
  endfunction

  // strobe-filtered errors, once the burst's data is in
  local function bit [1:0] choose_data_response(el_dram_burst burst);
    el_dram_error entry;
    foreach (errors[position]) begin
      entry = errors[position];
      if (entry.strobe == '0 || burst.beats != 1 || burst.strobe[0] !== entry.strobe ||
          burst.address + 40'd31 < entry.low || burst.address > entry.high)
        continue;
      if (entry.pass > 0 && (entry.data_bit < 0 || burst.data[0][entry.data_bit] === 1'b1)) begin
        entry.pass--;
        entry.passed++;
        return OKAY;
      end
      if (entry.count > 0) begin
        entry.count--;
        slverr_chosen++;
        return SLVERR;
      end
    end
    return OKAY;
  endfunction

  local function bit overlaps(el_dram_burst first, bit [39:0] address, int beats);
    bit [39:0] first_last = first.address + 40'(first.beats * 32 - 1);
    bit [39:0] last = address + 40'(beats * 32 - 1);
    return !(first_last < address || first.address > last);
  endfunction

  // A client must never read an address whose write it has not seen acknowledged.
  local function void check_hazard(bit [7:0] id, bit [39:0] address, int beats);
    foreach (aw_queue[position])
      if (aw_queue[position].id >> CLIENT_LSB == id >> CLIENT_LSB && overlaps(aw_queue[position], address, beats))
        hazards++;
    foreach (b_pending[position])
      if (b_pending[position].id >> CLIENT_LSB == id >> CLIENT_LSB && overlaps(b_pending[position], address, beats))
        hazards++;
    if (b_current != null && b_current.id >> CLIENT_LSB == id >> CLIENT_LSB && overlaps(b_current, address, beats))
      hazards++;
  endfunction

  // ==========================================================================
  // Channel bookkeeping
  // ==========================================================================

  local function void drop_all();
    dropped += longint'(outstanding());
    aw_queue.delete();
    w_data.delete();
    w_last.delete();
    w_strobe.delete();
    b_pending.delete();
    r_pending.delete();
    b_current = null;
    r_current = null;
    aw_held   = 0;
    w_held    = 0;
    ar_held   = 0;
  endfunction

  local function void pair_write_data();
    el_dram_burst burst;
    while (aw_queue.size() > 0 && w_data.size() > 0) begin
      burst = aw_queue[0];
      burst.data.push_back(w_data.pop_front());
      burst.strobe.push_back(w_strobe.pop_front());
      if (w_last.pop_front() != (burst.data.size() == burst.beats))
        protocol_error($sformatf("wlast misplaced in burst id %h at beat %0d of %0d", burst.id,
                                 burst.data.size(), burst.beats));
      if (burst.data.size() == burst.beats) begin
        void'(aw_queue.pop_front());
        if (burst.response == OKAY) burst.response = choose_data_response(burst);
        burst.due = cycle + longint'(latency) + delay_jitter();
        b_pending.push_back(burst);
      end
    end
  endfunction

  // oldest ready burst of each id, then a random pick among ids
  local function int pick(ref el_dram_burst pending[$]);
    int          candidates[$];
    bit    [7:0] seen      [$];
    bit          blocked;
    foreach (pending[position]) begin
      blocked = 0;
      foreach (seen[index]) if (seen[index] == pending[position].id) blocked = 1;
      if (!blocked) begin
        seen.push_back(pending[position].id);
        if (pending[position].due <= cycle) candidates.push_back(position);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // Records the cycle of every committed write into the range from low to high.
  function void watch(bit [39:0] low, bit [39:0] high);
    watch_low   = low;
    watch_high  = high;
    watch_armed = 1;
    watch_cycles.delete();
  endfunction

  local function void commit_write(el_dram_burst burst);
    logic [255:0] word;
    bit   [ 39:0] address;
    bit           touched = 0;
    if (burst.response == OKAY)
      foreach (burst.data[beat]) begin
        address = burst.address + 40'(32 * beat);
        for (int lane = 0; lane < 32; lane++)
          if (burst.strobe[beat][lane] && address + 40'(lane) >= watch_low &&
              address + 40'(lane) <= watch_high)
            touched = watch_armed;
        word = peek(burst.address + 40'(32 * beat));
        for (int lane = 0; lane < 32; lane++)
          if (burst.strobe[beat][lane]) word[lane*8+:8] = burst.data[beat][lane*8+:8];
        memory[64'(burst.address>>5)+64'(beat)] = word;
      end
    if (touched) watch_cycles.push_back(cycle);
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  local task automatic idle_outputs();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
  endtask

  task automatic run();
    el_dram_burst burst;
    int           position;
    logic [255:0] value;
    idle_outputs();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        if (outstanding() > 0 || w_data.size() > 0) drop_all();
        idle_outputs();
        continue;
      end

      // stability of the block's requests
      if (aw_held && (!vif.awvalid || {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 3'b0} !== aw_held_value))
        protocol_error("aw changed while stalled");
      if (w_held && (!vif.wvalid || vif.wdata !== w_held_data || {vif.wstrb, vif.wlast} !== w_held_side))
        protocol_error("w changed while stalled");
      if (ar_held && (!vif.arvalid || {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, 3'b0} !== ar_held_value))
        protocol_error("ar changed while stalled");
      aw_held       = vif.awvalid && !vif.awready;
      w_held        = vif.wvalid && !vif.wready;
      ar_held       = vif.arvalid && !vif.arready;
      aw_held_value = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 3'b0};
      w_held_data   = vif.wdata;
      w_held_side   = {vif.wstrb, vif.wlast};
      ar_held_value = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, 3'b0};

      // write address
      if (vif.awvalid && vif.awready) begin
        burst          = new();
        burst.id       = vif.awid;
        burst.address  = vif.awaddr;
        burst.beats    = int'(vif.awlen) + 1;
        burst.write    = 1;
        burst.order    = order_counter++;
        burst.response = choose_response(burst.address, burst.beats, 1);
        check_address("aw", vif.awaddr, burst.beats, vif.awsize, vif.awburst);
        aw_queue.push_back(burst);
        writes++;
        client_writes[3'(vif.awid >> CLIENT_LSB)]++;
      end

      // write data
      if (vif.wvalid && vif.wready) begin
        w_data.push_back(vif.wdata);
        w_strobe.push_back(vif.wstrb);
        w_last.push_back(vif.wlast);
        write_beats++;
      end
      pair_write_data();

      // write response
      if (b_current != null && vif.bvalid && vif.bready) begin
        if (b_current.response != OKAY) slverr_beats++;
        commit_write(b_current);
        b_current = null;
      end

      // read address
      if (vif.arvalid && vif.arready) begin
        burst          = new();
        burst.id       = vif.arid;
        burst.address  = vif.araddr;
        burst.beats    = int'(vif.arlen) + 1;
        burst.write    = 0;
        burst.order    = order_counter++;
        burst.due      = cycle + longint'(latency) + delay_jitter();
        burst.response = choose_response(burst.address, burst.beats, 0);
        check_address("ar", vif.araddr, burst.beats, vif.arsize, vif.arburst);
        check_hazard(burst.id, burst.address, burst.beats);
        for (int beat = 0; beat < burst.beats; beat++) begin
          value = peek(burst.address + 40'(beat * 32));
          if (burst.response != OKAY) value = {8{$urandom()}};
          burst.data.push_back(value);
        end
        r_pending.push_back(burst);
        reads++;
        client_reads[3'(vif.arid >> CLIENT_LSB)]++;
      end

      // read data
      if (r_current != null && vif.rvalid && vif.rready) begin
        if (r_current.response != OKAY) slverr_beats++;
        r_current.sent++;
        read_beats++;
        if (r_current.sent == r_current.beats) r_current = null;
        else if (interleave) begin
          r_pending.push_front(r_current);
          r_current = null;
        end
      end
      if (outstanding() > outstanding_peak) outstanding_peak = outstanding();

      // next outputs
      vif.awready <= ($urandom_range(99) < ready_percent);
      vif.wready  <= (w_data.size() < w_buffer_limit) && ($urandom_range(99) < ready_percent);
      vif.arready <= ($urandom_range(99) < ready_percent);

      if (b_current == null && $urandom_range(99) < valid_percent) begin
        position = pick(b_pending);
        if (position >= 0) begin
          b_current = b_pending[position];
          b_pending.delete(position);
          if (b_current.response != OKAY) slverr_count++;
        end
      end
      vif.bvalid <= (b_current != null);
      vif.bid    <= (b_current != null) ? b_current.id : 8'($urandom());
      vif.bresp  <= (b_current != null) ? b_current.response : 2'($urandom());

      if (r_current == null && $urandom_range(99) < valid_percent) begin
        position = pick(r_pending);
        if (position >= 0) begin
          r_current = r_pending[position];
          r_pending.delete(position);
          foreach (r_pending[index])
            if (r_pending[index].order < r_current.order && r_current.sent == 0) begin
              reordered++;
              break;
            end
          if (r_current.sent == 0 && r_current.response != OKAY) slverr_count++;
        end
      end
      if (r_current != null) begin
        vif.rvalid <= 1'b1;
        vif.rid    <= r_current.id;
        vif.rdata  <= r_current.data[r_current.sent];
        vif.rresp  <= r_current.response;
        vif.rlast  <= (r_current.sent == r_current.beats - 1);
      end else begin
        vif.rvalid <= 1'b0;
        vif.rid    <= 8'($urandom());
        vif.rdata  <= {8{$urandom()}};
        vif.rresp  <= 2'($urandom());
        vif.rlast  <= 1'($urandom());
      end
    end
  endtask
endclass
