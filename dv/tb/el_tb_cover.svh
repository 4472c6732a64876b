// ============================================================================
// el_tb_cover.svh : test plan covergroups on the el_top ports
// ============================================================================

  // The generated covergroup code hides its own sample arguments and leaves
  // members unused.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int COVER_THRESHOLD_ONE   = 0;
  localparam int COVER_THRESHOLD_ABOVE = 1;
  localparam int COVER_HOLDOFF         = 2;

  // client * 2 + write
  covergroup axi_error_group with function sample(int code);
    client_point: coverpoint code {
      bins flow_table_read  = {0};
      bins flow_table_write = {1};
      bins reassembly_read  = {2};
      bins reassembly_write = {3};
      bins ring_write       = {5};
      bins rule_dma_read    = {6};
    }
  endgroup

  covergroup interrupt_group with function sample(int cause);
    cause_point: coverpoint cause {
      bins threshold_one   = {COVER_THRESHOLD_ONE};
      bins threshold_above = {COVER_THRESHOLD_ABOVE};
      bins holdoff         = {COVER_HOLDOFF};
    }
  endgroup

  covergroup read_order_group with function sample(bit reordered);
    order_point: coverpoint reordered {
      bins in_order  = {0};
      bins reordered = {1};
    }
  endgroup

  covergroup reset_group with function sample(bit traffic);
    traffic_point: coverpoint traffic {
      bins idle          = {0};
      bins under_traffic = {1};
    }
  endgroup

  axi_error_group  axi_error_cover  = new();
  interrupt_group  interrupt_cover  = new();
  read_order_group read_order_cover = new();
  reset_group      reset_cover      = new();

  // ==========================================================================
  // Port state
  // ==========================================================================

  // Ring records are counted when their write is issued, so a record still in
  // flight counts as pending; an interrupt raised by IRQ_HOLDOFF while a write
  // that reaches IRQ_THRESHOLD is open is counted as a threshold interrupt.
  bit [19:0] cover_threshold;
  bit [31:0] cover_records;
  bit [31:0] cover_tail;
  bit        cover_error;
  bit        cover_irq;
  bit        cover_in_frame;
  bit        cover_traffic;
  bit [ 7:0] cover_read_ids  [$];

  initial begin
    cover_threshold = 20'd1;
    cover_records   = 0;
    cover_tail      = 0;
    cover_error     = 0;
    cover_irq       = 0;
    cover_in_frame  = 0;
    cover_traffic   = 0;
  end

  // The clock process can clear the in-frame flag in the time step in which
  // rst_n falls, and m_axis_tvalid is low in reset, so the traffic seen at
  // the last clock edge out of reset is kept apart and counted as well.
  always @(negedge rst_n)
    reset_cover.sample(ingress.tvalid === 1'b1 || egress.tvalid === 1'b1 || cover_in_frame ||
                       cover_traffic);

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit [31:0] pending;
    int        position;
    if (rst_n !== 1'b1) begin
      cover_records  = 0;
      cover_tail     = 0;
      cover_error    = 0;
      cover_irq      = 0;
      cover_in_frame = 0;
      cover_read_ids.delete();
    end else begin
      // register writes
      if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite) begin
        if (apb_bus.paddr == REG_IRQ_THRESHOLD) cover_threshold = apb_bus.pwdata[19:0];
        if (apb_bus.paddr == REG_RING_TAIL) cover_tail = apb_bus.pwdata;
        if (apb_bus.paddr == REG_ERR_STATUS) cover_error = 0;
      end

      // ingress frames
      if (ingress.tvalid && ingress.tready) cover_in_frame = !ingress.tlast;
      cover_traffic = ingress.tvalid === 1'b1 || egress.tvalid === 1'b1 || cover_in_frame;

      // ring writes and error responses
      if (memory_bus.awvalid && memory_bus.awready && memory_bus.awid >> el_dram_model::CLIENT_LSB == 2)
        cover_records += 32'(memory_bus.awlen) + 1;
      if (memory_bus.bvalid && memory_bus.bready && memory_bus.bresp != 2'b00) begin
        axi_error_cover.sample(int'(memory_bus.bid >> el_dram_model::CLIENT_LSB) * 2 + 1);
        cover_error = 1;
      end
      if (memory_bus.rvalid && memory_bus.rready && memory_bus.rresp != 2'b00) begin
        axi_error_cover.sample(int'(memory_bus.rid >> el_dram_model::CLIENT_LSB) * 2);
        cover_error = 1;
      end

      // read bursts answered ahead of an older burst
      if (memory_bus.arvalid && memory_bus.arready) cover_read_ids.push_back(memory_bus.arid);
      if (memory_bus.rvalid && memory_bus.rready && memory_bus.rlast) begin
        position = -1;
        foreach (cover_read_ids[index])
          if (position < 0 && cover_read_ids[index] == memory_bus.rid) position = index;
        if (position >= 0) begin
          read_order_cover.sample(position != 0);
          cover_read_ids.delete(position);
        end
      end

      // Interrupt moderation. irq also carries IRQ_STATUS.ERROR, so an edge
      // while an error response is uncleared has no known cause.
      pending = (cover_records - cover_tail) & ((32'd1 << RING_LOG2) - 1);
      if (irq === 1'b1 && !cover_irq && !cover_error)
        interrupt_cover.sample(pending < 32'(cover_threshold) ? COVER_HOLDOFF :
                               cover_threshold > 20'd1 ? COVER_THRESHOLD_ABOVE : COVER_THRESHOLD_ONE);
      cover_irq = irq === 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Counters the model does not predict, read once at the end of a run.
  task automatic cover_counters();
    longint value [el_ref_model::COUNTERS];
    foreach (value[index]) read_counter(index, value[index]);
    el_cover::counters(value, policy[1]);
  endtask

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */
