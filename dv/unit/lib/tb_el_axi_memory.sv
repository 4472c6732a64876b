// ============================================================================
// tb_el_axi_memory.sv : AXI4 slave memory with random latency and order
// ============================================================================

module tb_el_axi_memory
  import el_lib_tb_pkg::*;
#(
    parameter int SEED        = 1,
    parameter int MIN_LATENCY = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  int                        ready_percent,
    input  int                        address_ready_percent,
    input  logic                      awvalid,
    output logic                      awready,
    input  logic [               7:0] awid,
    input  logic [              39:0] awaddr,
    input  logic [               7:0] awlen,
    input  logic                      wvalid,
    output logic                      wready,
    input  logic [AXI_DATA_WIDTH-1:0] wdata,
    input  logic                      wlast,
    output logic                      bvalid,
    input  logic                      bready,
    output logic [               7:0] bid,
    output logic [               1:0] bresp,
    input  logic                      arvalid,
    output logic                      arready,
    input  logic [               7:0] arid,
    input  logic [              39:0] araddr,
    input  logic [               7:0] arlen,
    output logic                      rvalid,
    input  logic                      rready,
    output logic [               7:0] rid,
    output logic [AXI_DATA_WIDTH-1:0] rdata,
    output logic [               1:0] rresp,
    output logic                      rlast,
    output int                        interleave_total
);

  typedef struct {
    int     id;
    longint address;
    int     length;
    int     beat;
    longint due;
  } request_t;

  // Read through a ref argument, which lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned                      state;
  /* verilator lint_on UNUSEDSIGNAL */
  longint                           now;
  request_t                         writes_open  [$];
  request_t                         responses    [$];
  request_t                         reads        [$];
  logic        [AXI_DATA_WIDTH-1:0] memory       [longint];
  int                               last_read_id;

  function automatic logic [AXI_DATA_WIDTH-1:0] memory_data(input longint beat_address);
    return memory.exists(beat_address) ? memory[beat_address] : initial_data(beat_address);
  endfunction

  // Oldest entry of its ID and due
  function automatic bit eligible(input request_t list[$], input int index);
    if (list[index].due > now) return 1'b0;
    for (int earlier = 0; earlier < index; earlier++) begin
      if (list[earlier].id == list[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick(input request_t list[$]);
    int choices[$];
    foreach (list[index]) if (eligible(list, index)) choices.push_back(index);
    if (choices.size() == 0) return -1;
    return choices[next_random(state)%choices.size()];
  endfunction

  initial begin
    state            = SEED;
    now              = 0;
    last_read_id     = -1;
    interleave_total = 0;
  end

  // Queue updates are blocking, as in any testbench model
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open.delete();
      responses.delete();
      reads.delete();
      memory.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      now++;

      // Write address, client matches its region
      if (awvalid && awready) begin
        if ((longint'(awaddr) / AXI_REGION_BYTES) != longint'(awid[7:5]))
          $fatal(1, "FAIL axi memory: awid %h for address %h", awid, awaddr);
        writes_open.push_back('{int'(awid), longint'(awaddr), int'(awlen), 0, 0});
      end

      // Write data in address order
      if (wvalid && wready) begin
        if (writes_open.size() == 0) $fatal(1, "FAIL axi memory: write data without address");
        memory[(writes_open[0].address/AXI_BEAT_BYTES)+longint'(writes_open[0].beat)] = wdata;
        if (wlast != (writes_open[0].beat == writes_open[0].length))
          $fatal(
              1,
              "FAIL axi memory: wlast on beat %0d of %0d",
              writes_open[0].beat,
              writes_open[0].length
          );
        writes_open[0].beat++;
        if (wlast) begin
          automatic request_t done = writes_open.pop_front();
          done.due = now + longint'(MIN_LATENCY) + random_below(state, 40);
          responses.push_back(done);
        end
      end

      // Read address
      if (arvalid && arready) begin
        if ((longint'(araddr) / AXI_REGION_BYTES) != longint'(arid[7:5]))
          $fatal(1, "FAIL axi memory: arid %h for address %h", arid, araddr);
        reads.push_back('{int'(arid), longint'(araddr), int'(arlen), 0,
                        now + longint'(MIN_LATENCY) + random_below(state, 60)});
      end

      // Write response
      if (bvalid && bready) begin
        foreach (responses[index]) begin
          if (responses[index].id == int'(bid)) begin
            responses.delete(index);
            break;
          end
        end
      end
      if (!bvalid || bready) begin
        automatic int index = pick(responses);
        bvalid <= (index >= 0) && chance(state, 80);
        if (index >= 0) begin
          bid   <= 8'(responses[index].id);
          bresp <= 2'b00;
        end
      end

      // Read data, interleaved across IDs
      if (rvalid && rready) begin
        foreach (reads[index]) begin
          if (reads[index].id == int'(rid)) begin
            reads[index].beat++;
            if (rlast) reads.delete(index);
            break;
          end
        end
      end
      if (!rvalid || rready) begin
        automatic int index = pick(reads);
        rvalid <= (index >= 0) && chance(state, 85);
        if (index >= 0) begin
          if (last_read_id >= 0 && last_read_id != reads[index].id && reads[index].beat != 0)
            interleave_total <= interleave_total + 1;
          last_read_id = reads[index].id;
          rid <= 8'(reads[index].id);
          rdata <= memory_data(
              (reads[index].address / AXI_BEAT_BYTES) + longint'(reads[index].beat)
          );
          rresp <= 2'b00;
          rlast <= (reads[index].beat == reads[index].length);
        end
      end

      awready <= chance(state, address_ready_percent);
      wready  <= chance(state, ready_percent);
      arready <= chance(state, ready_percent);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
