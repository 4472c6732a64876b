// ============================================================================
// tb_el_axi_client.sv : random AXI client with its own memory model
// ============================================================================

module tb_el_axi_client
  import el_lib_tb_pkg::*;
#(
    parameter int CLIENT     = 0,
    parameter int SEED       = 1,
    parameter int SPAN_BYTES = 8192
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  int                        activity_percent,
    input  int                        ready_percent,
    output logic                      awvalid,
    input  logic                      awready,
    output logic [               4:0] awtag,
    output logic [              39:0] awaddr,
    output logic [               7:0] awlen,
    output logic                      wvalid,
    input  logic                      wready,
    output logic [AXI_DATA_WIDTH-1:0] wdata,
    output logic                      wlast,
    input  logic                      bvalid,
    output logic                      bready,
    input  logic [               4:0] btag,
    input  logic [               1:0] bresp,
    output logic                      arvalid,
    input  logic                      arready,
    output logic [               4:0] artag,
    output logic [              39:0] araddr,
    output logic [               7:0] arlen,
    input  logic                      rvalid,
    output logic                      rready,
    input  logic [               4:0] rtag,
    input  logic [AXI_DATA_WIDTH-1:0] rdata,
    input  logic [               1:0] rresp,
    input  logic                      rlast,
    output int                        write_total,
    output int                        read_total,
    output int                        idle_cycles
);

  localparam longint BASE = longint'(CLIENT) * AXI_REGION_BYTES;
  localparam int IN_FLIGHT_LIMIT = 8;

  // Read through a ref argument, which lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned                      state;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_burst                         address_queue  [$];
  axi_burst                         data_queue     [$];
  axi_burst                         writes_waiting [$];
  axi_burst                         read_presented;
  axi_burst                         reads_waiting  [$];
  logic        [AXI_DATA_WIDTH-1:0] model          [longint];

  function automatic logic [AXI_DATA_WIDTH-1:0] model_data(input longint address);
    longint beat_address = address / AXI_BEAT_BYTES;
    return model.exists(beat_address) ? model[beat_address] : initial_data(beat_address);
  endfunction

  function automatic logic [AXI_DATA_WIDTH-1:0] random_data();
    logic [AXI_DATA_WIDTH-1:0] value;
    for (int word = 0; word < AXI_DATA_WIDTH / 32; word++) value[word*32+:32] = next_random(state);
    return value;
  endfunction

  // Random burst that stays inside one 4 KiB page of the client region
  function automatic axi_burst random_burst();
    axi_burst burst = new();
    int       room;
    burst.tag = int'(next_random(state) % 32);
    burst.address = BASE +
        (longint'(next_random(state)) % (longint'(SPAN_BYTES) / AXI_BEAT_BYTES)) * AXI_BEAT_BYTES;
    room = int'((4096 - (burst.address % 4096)) / AXI_BEAT_BYTES);
    burst.length = int'(next_random(state) % 16);
    if (next_random(state) % 8 == 0) burst.length = int'(next_random(state) % 64);
    if (burst.length > room - 1) burst.length = room - 1;
    burst.beat = 0;
    return burst;
  endfunction

  function automatic bit overlaps_any(input axi_burst candidate, input axi_burst list[$]);
    foreach (list[index]) begin
      if (list[index].overlaps(candidate.address, candidate.length)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find_tag(input axi_burst list[$], input int tag);
    foreach (list[index]) begin
      if (list[index].tag == tag) return index;
    end
    return -1;
  endfunction

  initial begin
    state       = SEED;
    write_total = 0;
    read_total  = 0;
    idle_cycles = 0;
  end

  // Queue and class updates are blocking, as in any testbench model
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_queue.delete();
      data_queue.delete();
      writes_waiting.delete();
      reads_waiting.delete();
      read_presented = null;
      model.delete();
      awvalid     <= 1'b0;
      wvalid      <= 1'b0;
      arvalid     <= 1'b0;
      bready      <= 1'b0;
      rready      <= 1'b0;
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;

      // Write address accepted
      if (awvalid && awready) void'(address_queue.pop_front());

      // Write data accepted
      if (wvalid && wready) begin
        data_queue[0].beat++;
        if (wlast) void'(data_queue.pop_front());
      end

      // Write response
      if (bvalid && bready) begin
        automatic int index = find_tag(writes_waiting, int'(btag));
        if (index < 0) $fatal(1, "FAIL axi client %0d: response for idle tag %0d", CLIENT, btag);
        if (bresp != 2'b00) $fatal(1, "FAIL axi client %0d: bresp %0d", CLIENT, bresp);
        for (int beat = 0; beat <= writes_waiting[index].length; beat++) begin
          model[(writes_waiting[index].address/AXI_BEAT_BYTES)+longint'(beat)] = writes_waiting[index].data[beat];
        end
        writes_waiting.delete(index);
        write_total <= write_total + 1;
        idle_cycles <= 0;
      end

      // Read address accepted
      if (arvalid && arready) begin
        reads_waiting.push_back(read_presented);
        read_presented = null;
      end

      // Read data
      if (rvalid && rready) begin
        automatic int index = find_tag(reads_waiting, int'(rtag));
        if (index < 0) $fatal(1, "FAIL axi client %0d: read data for idle tag %0d", CLIENT, rtag);
        if (rresp != 2'b00) $fatal(1, "FAIL axi client %0d: rresp %0d", CLIENT, rresp);
        if (rdata != reads_waiting[index].data[reads_waiting[index].beat])
          $fatal(
              1,
              "FAIL axi client %0d: tag %0d beat %0d data mismatch",
              CLIENT,
              rtag,
              reads_waiting[index].beat
          );
        if (rlast != (reads_waiting[index].beat == reads_waiting[index].length))
          $fatal(
              1,
              "FAIL axi client %0d: tag %0d rlast on beat %0d of %0d",
              CLIENT,
              rtag,
              reads_waiting[index].beat,
              reads_waiting[index].length
          );
        reads_waiting[index].beat++;
        if (rlast) begin
          reads_waiting.delete(index);
          read_total  <= read_total + 1;
          idle_cycles <= 0;
        end
      end

      // New write, kept clear of this client's reads and writes
      if (chance(state, activity_percent / 2) && writes_waiting.size() < IN_FLIGHT_LIMIT) begin
        automatic axi_burst burst = random_burst();
        if (!overlaps_any(
                burst, reads_waiting
            ) && !overlaps_any(
                burst, writes_waiting
            ) && !(read_presented != null && read_presented.overlaps(
                burst.address, burst.length
            ))) begin
          for (int beat = 0; beat <= burst.length; beat++) burst.data.push_back(random_data());
          address_queue.push_back(burst);
          data_queue.push_back(burst);
          writes_waiting.push_back(burst);
        end
      end

      // New read, kept clear of this client's unacknowledged writes
      if (read_presented == null && chance(
              state, activity_percent
          ) && reads_waiting.size() < IN_FLIGHT_LIMIT) begin
        automatic axi_burst burst = random_burst();
        if (!overlaps_any(burst, writes_waiting)) begin
          for (int beat = 0; beat <= burst.length; beat++) begin
            burst.data.push_back(model_data(burst.address + longint'(beat) * AXI_BEAT_BYTES));
          end
          read_presented = burst;
        end
      end

      // Drive write address
      if (!awvalid || awready) begin
        awvalid <= (address_queue.size() != 0) && chance(state, 80);
        if (address_queue.size() != 0) begin
          awtag  <= 5'(address_queue[0].tag);
          awaddr <= 40'(address_queue[0].address);
          awlen  <= 8'(address_queue[0].length);
        end
      end

      // Drive write data, possibly ahead of its address
      if (!wvalid || wready) begin
        wvalid <= (data_queue.size() != 0) && chance(state, 85);
        if (data_queue.size() != 0) begin
          wdata <= data_queue[0].data[data_queue[0].beat];
          wlast <= (data_queue[0].beat == data_queue[0].length);
        end
      end

      // Drive read address
      if (!arvalid || arready) begin
        arvalid <= (read_presented != null);
        if (read_presented != null) begin
          artag  <= 5'(read_presented.tag);
          araddr <= 40'(read_presented.address);
          arlen  <= 8'(read_presented.length);
        end
      end

      bready <= chance(state, ready_percent);
      rready <= chance(state, ready_percent);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
