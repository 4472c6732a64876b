// ============================================================================
// tb_el_fcache_stub.svh : traffic, stub clients and reference counts
// ============================================================================

  // ==========================================================================
  // Flow table of the test
  // ==========================================================================
  logic [   EL_KEY_W-1:0] flow_key      [int];
  logic [EL_BUCKET_W-1:0] flow_bucket1  [int];
  logic [EL_BUCKET_W-1:0] flow_bucket2  [int];
  logic [    EL_FP_W-1:0] flow_fp       [int];
  int                     flow_sent     [int];
  int                     flow_next     [int];
  int                     flow_handle   [int];
  int                     flow_pins     [int];
  bit                     flow_parked   [int];
  bit                     flow_closing  [int];
  bit                     flow_aged     [int];
  int                     tcp_count     [int];
  int                     act_count     [int];
  int                     disp_count    [int];
  int                     tcp_accepted  [int];
  int                     act_accepted  [int];
  int                     flow_of_handle[int];
  int                     flows_total;

  // Records carry a test tag in the ACK field
  int                     tag_flow      [int];
  int                     tag_kind      [int];
  int                     tag_tcp_seen  [int];
  int                     tag_act_seen  [int];
  bit                     tag_read      [int];
  int                     tag_next = 1;

  localparam int KIND_PKT = 0;
  localparam int ACT_FIELD_W   = 6;
  localparam int ACT_FIELD_MOD = 1 << ACT_FIELD_W;
  localparam int KIND_REINJECT = 1;

  function automatic void flow_create(int flow, int set_index);
    logic [EL_KEY_W-1:0] key;
    logic [319:0] bits;
    logic [EL_BUCKET_W-1:0] bucket;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
            $urandom, $urandom};
    key = bits[EL_KEY_W-1:0];
    key[31:0] = flow;
    key[EL_KEY_PROTO_LSB+:8] = EL_PROTO_TCP;
    bucket = EL_BUCKET_W'($urandom);
    bucket[EL_CACHE_SET_W-1:0] = EL_CACHE_SET_W'(set_index);
    flow_key[flow]     = key;
    flow_bucket1[flow] = bucket;
    flow_bucket2[flow] = EL_BUCKET_W'($urandom);
    flow_fp[flow]      = {16'(flow), 23'($urandom), EL_CACHE_SET_W'(set_index)};
    flow_sent[flow]    = 0;
    flow_next[flow]    = 0;
    flow_handle[flow]  = -1;
    flow_pins[flow]    = 0;
    flow_parked[flow]  = 1'b0;
    flow_closing[flow] = 1'b0;
    tcp_count[flow]    = 0;
    act_count[flow]    = 0;
    disp_count[flow]   = 0;
    tcp_accepted[flow] = 0;
    act_accepted[flow] = 0;
  endfunction

  function automatic logic [EL_PKT_W-1:0] make_record(int flow, int serial, int kind,
                                                        logic [2:0] ptype, bit syn);
    logic [EL_PKT_W-1:0] record;
    int tag;
    tag = tag_next;
    tag_next++;
    tag_flow[tag] = flow;
    tag_kind[tag] = kind;
    tag_read[tag] = 1'b0;
    record = '0;
    record[EL_PKT_ID_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'(tag);
    record[EL_PKT_LEN_LSB+:EL_LEN_W] = 12'd64;
    record[EL_PKT_SEQ_LSB+:32] = 32'(serial);
    record[EL_PKT_ACK_LSB+:32] = 32'(tag);
    record[EL_PKT_FLAGS_LSB+EL_TCPF_SYN] = syn;
    record[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = ptype;
    return record;
  endfunction

  // ==========================================================================
  // Input drivers
  // ==========================================================================
  typedef struct {
    int                  flow;
    logic [EL_PKT_W-1:0] record;
  } lookup_item_t;

  typedef struct {
    int                   handle;
    logic [EL_PKT_W-1:0]  record;
  } reinject_item_t;

  typedef struct {
    int                   handle;
    logic [EL_FCOP_W-1:0] op;
  } op_item_t;

  lookup_item_t   lookup_queue  [$];
  // cycle each record was taken by el_fcache, and the longest wait of a
  // packet record from there to its delivery
  int             fkey_accept_cycle[int];
  int             fill_wait_max;
  reinject_item_t reinject_queue[$];
  op_item_t       disp_op_queue [$];
  op_item_t       rsm_op_queue  [$];
  int             unpin_queue   [$];
  int             disp_pin_issued;
  int             disp_pin_accepted;
  int             chains_open;

  logic fkey_taken;
  logic rsm_taken;
  logic tcp_op_taken;
  logic disp_op_taken;
  logic rsm_op_taken;
  logic unpin_taken;
  logic tcp_ctx_taken;
  logic disp_ctx_taken;
  logic act_ctx_taken;

  always @(posedge clk) begin
    fkey_taken     <= fkey_valid && fkey_ready;
    rsm_taken      <= rsm_valid && rsm_ready;
    tcp_op_taken   <= tcp_op_valid && tcp_op_ready;
    disp_op_taken  <= disp_op_valid && disp_op_ready;
    rsm_op_taken   <= rsm_op_valid && rsm_op_ready;
    unpin_taken    <= pbuf_unpin_valid && pbuf_unpin_ready;
    tcp_ctx_taken  <= tcp_ctx_valid && tcp_ctx_ready;
    disp_ctx_taken <= disp_ctx_valid && disp_ctx_ready;
    act_ctx_taken  <= act_ctx_valid && act_ctx_ready;
  end

  task automatic idle_gap();
    while ($urandom_range(0, 99) >= valid_percent) @(negedge clk);
  endtask

  initial begin : fkey_driver
    lookup_item_t item;
    int pop_epoch;
    fkey_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && lookup_queue.size() > 0) begin
        item = lookup_queue.pop_front();
        pop_epoch = epoch;
        idle_gap();
        if (pop_epoch != epoch) continue;
        fkey_valid   = 1'b1;
        fkey_pkt     = item.record;
        fkey_key     = flow_key[item.flow];
        fkey_bucket1 = flow_bucket1[item.flow];
        fkey_bucket2 = flow_bucket2[item.flow];
        fkey_fp      = flow_fp[item.flow];
        do @(negedge clk); while (!fkey_taken && !in_reset);
        fkey_valid = 1'b0;
        fkey_accept_cycle[int'(item.record[EL_PKT_ACK_LSB+:32])] = cycle;
      end
    end
  end

  initial begin : rsm_driver
    reinject_item_t item;
    int pop_epoch;
    rsm_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && reinject_queue.size() > 0) begin
        item = reinject_queue.pop_front();
        pop_epoch = epoch;
        idle_gap();
        if (pop_epoch != epoch) continue;
        rsm_valid = 1'b1;
        rsm_pkt   = item.record;
        rsm_flow  = EL_FLOW_W'(item.handle);
        do @(negedge clk); while (!rsm_taken && !in_reset);
        rsm_valid = 1'b0;
      end
    end
  end

  initial begin : disp_op_driver
    op_item_t item;
    disp_op_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && disp_op_queue.size() > 0) begin
        item = disp_op_queue.pop_front();
        disp_op_valid = 1'b1;
        disp_op       = item.op;
        disp_op_flow  = EL_FLOW_W'(item.handle);
        do @(negedge clk); while (!disp_op_taken && !in_reset);
        disp_op_valid = 1'b0;
        if (!in_reset && item.op == EL_FCOP_PIN) disp_pin_accepted++;
        if (!in_reset && item.op == EL_FCOP_UNPIN) handle_unpinned(item.handle, "op port");
      end
    end
  end

  initial begin : rsm_op_driver
    op_item_t item;
    rsm_op_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && rsm_op_queue.size() > 0) begin
        item = rsm_op_queue.pop_front();
        rsm_op_valid = 1'b1;
        rsm_op       = item.op;
        rsm_op_flow  = EL_FLOW_W'(item.handle);
        do @(negedge clk); while (!rsm_op_taken && !in_reset);
        rsm_op_valid = 1'b0;
        if (!in_reset && item.op == EL_FCOP_UNPIN) handle_unpinned(item.handle, "op port");
      end
    end
  end

  initial begin : unpin_driver
    int handle;
    int pop_epoch;
    pbuf_unpin_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && unpin_queue.size() > 0) begin
        handle = unpin_queue.pop_front();
        pop_epoch = epoch;
        idle_gap();
        if (pop_epoch != epoch) continue;
        pbuf_unpin_valid = 1'b1;
        pbuf_unpin_flow  = EL_FLOW_W'(handle);
        do @(negedge clk); while (!unpin_taken && !in_reset);
        pbuf_unpin_valid = 1'b0;
        if (!in_reset) handle_unpinned(handle, "pbuf");
      end
    end
  end

  // ==========================================================================
  // Pin bookkeeping
  // ==========================================================================
  int handle_pins[int];

  function automatic void handle_pinned(int handle);
    if (in_reset) return;
    if (!handle_pins.exists(handle)) handle_pins[handle] = 0;
    handle_pins[handle]++;
  endfunction

  function automatic void handle_unpinned(int handle, string who = "");
    if (in_reset) return;
    if (!handle_pins.exists(handle) || handle_pins[handle] == 0) begin
      fail($sformatf("unpin of handle %0d without a pin (%s)", handle, who));
    end else begin
      handle_pins[handle]--;
    end
  endfunction

  // ==========================================================================
  // Stub el_tcp ports
  // ==========================================================================
  task automatic tcp_op_send(int handle, logic [EL_FCOP_W-1:0] op);
    tcp_op_valid = 1'b1;
    tcp_op       = op;
    tcp_op_flow  = EL_FLOW_W'(handle);
    do @(negedge clk); while (!tcp_op_taken && !in_reset);
    tcp_op_valid = 1'b0;
  endtask

  task automatic tcp_ctx_send(int flow, int handle, int value);
    tcp_ctx_valid = 1'b1;
    tcp_ctx_flow  = EL_FLOW_W'(handle);
    tcp_ctx_mask  = 64'h0000_0000_0000_000F;
    tcp_ctx_data  = '0;
    tcp_ctx_data[31:0] = 32'(value);
    if (held_contexts) begin
      // flow valid, odd flows hold a segment in direction 0, last seen now
      tcp_ctx_mask = 64'h0F05_000F_0000_000F;
      tcp_ctx_data[EL_CTX_LOWSEQ0_LSB+:32] = 32'(flow * 1000 + 7);
      tcp_ctx_data[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] =
          (flow % 2 == 1 && !hold_released.exists(flow)) ? 4'd1 : 4'd0;
      tcp_ctx_data[EL_CTX_FLAGS_LSB+EL_CTXF_VALID] = 1'b1;
      tcp_ctx_data[EL_CTX_SEEN_LSB+:32] = now;
    end
    do @(negedge clk); while (!tcp_ctx_taken && !in_reset);
    tcp_ctx_valid = 1'b0;
    if (held_contexts && flow % 2 == 1 && !in_reset && !hold_start_cycle.exists(flow) &&
        !hold_released.exists(flow)) begin
      hold_start_cycle[flow] = cycle;
      hold_start_now[flow]   = int'(now);
    end
    if (!in_reset) tcp_accepted[flow] = value;
    flow_written(flow);
  endtask

  // ==========================================================================
  // Stub el_disp and el_act context ports
  // ==========================================================================
  typedef struct {
    int flow;
    int handle;
  } job_item_t;

  job_item_t disp_job_queue[$];
  job_item_t act_job_queue [$];
  int        disp_accepted [int];

  initial begin : disp_ctx_driver
    job_item_t item;
    int value;
    disp_ctx_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && disp_job_queue.size() > 0) begin
        item = disp_job_queue.pop_front();
        disp_count[item.flow]++;
        value = disp_count[item.flow];
        disp_ctx_valid = 1'b1;
        disp_ctx_write = 1'b1;
        disp_ctx_flow  = EL_FLOW_W'(item.handle);
        disp_ctx_mask  = 64'h0000_0000_000F_0000;
        disp_ctx_data  = '0;
        disp_ctx_data[EL_CTX_STATES0_LSB+:32] = 32'(value);
        do @(negedge clk); while (!disp_ctx_taken && !in_reset);
        if (in_reset) begin
          disp_ctx_valid = 1'b0;
          continue;
        end
        disp_accepted[item.flow] = value;
        flow_written(item.flow);
        disp_ctx_write = 1'b0;
        disp_ctx_mask  = '0;
        do @(negedge clk); while (!disp_ctx_taken && !in_reset);
        disp_ctx_valid = 1'b0;
        if (in_reset) continue;
        while (!disp_read_seen && !in_reset) @(negedge clk);
        if (in_reset) continue;
        disp_read_seen = 1'b0;
        if (disp_read_data[EL_CTX_STATES0_LSB+:32] != 32'(value)) begin
          fail($sformatf("flow %0d: el_disp read %0d, wrote %0d", item.flow,
                         disp_read_data[EL_CTX_STATES0_LSB+:32], value));
        end
        disp_op_queue.push_back('{handle: item.handle, op: EL_FCOP_UNPIN});
      end
    end
  end

  logic                disp_read_seen;
  initial disp_read_seen = 1'b0;
  logic [EL_CTX_W-1:0] disp_read_data;
  always @(posedge clk) begin
    if (rst_n && disp_ctx_rvalid) begin
      if (disp_read_seen) fail("el_disp read data without a request");
      disp_read_seen <= 1'b1;
      disp_read_data <= disp_ctx_rdata;
    end
  end

  initial begin : act_ctx_driver
    job_item_t item;
    act_ctx_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && act_job_queue.size() > 0) begin
        item = act_job_queue.pop_front();
        act_count[item.flow]++;
        act_ctx_valid = 1'b1;
        act_ctx_flow  = EL_FLOW_W'(item.handle);
        act_ctx_mask  = 64'h0008_0000_0000_0000;
        act_ctx_data  = '0;
        act_ctx_data[EL_CTX_ACT_LSB+:ACT_FIELD_W] = ACT_FIELD_W'(act_count[item.flow]);
        do @(negedge clk); while (!act_ctx_taken && !in_reset);
        act_ctx_valid = 1'b0;
        if (in_reset) continue;
        act_accepted[item.flow] = act_count[item.flow];
        flow_written(item.flow);
        unpin_queue.push_back(item.handle);
      end
    end
  end

  // ==========================================================================
  // Context seen by each delivery
  // ==========================================================================
  always @(posedge clk) begin
    int tag;
    int flow;
    if (u_dut.u_ctx.dlv_read_fire) begin
      tag = int'(u_dut.u_ctx.dlv_read_pkt[EL_PKT_ACK_LSB+:32]);
      if (tag_flow.exists(tag)) begin
        flow = tag_flow[tag];
        tag_read[tag]     = 1'b1;
        tag_tcp_seen[tag] = tcp_accepted[flow];
        tag_act_seen[tag] = act_accepted[flow];
        tag_disp_seen[tag] = disp_accepted.exists(flow) ? disp_accepted[flow] : 0;
      end
    end
  end
  int tag_disp_seen[int];

  // A delivery waits in el_fcache with every later write merged into it, so
  // its fields lie between the values at its read and at its take, and equal
  // the latter once the flow's last write is a few cycles old.
  int flow_write_cycle[int];
  int tag_tcp_take[int];
  int tag_act_take[int];
  int tag_disp_take[int];
  bit tag_settled[int];

  function automatic void record_take(int tag);
    int flow;
    if (!tag_flow.exists(tag)) return;
    flow = tag_flow[tag];
    tag_tcp_take[tag]  = tcp_accepted[flow];
    tag_act_take[tag]  = act_accepted[flow];
    tag_disp_take[tag] = disp_accepted.exists(flow) ? disp_accepted[flow] : 0;
    tag_settled[tag]   = !flow_write_cycle.exists(flow) || (flow_write_cycle[flow] + 4 <= cycle);
  endfunction

  function automatic bit field_ok(int value, int at_read, int at_take, bit settled);
    if (settled) return value == at_take;
    return value >= at_read && value <= at_take;
  endfunction

  // The el_act count keeps to the low six bits of the action byte, because
  // the top two carry el_fcache's timer stamp off chip and an install clears
  // them. Counts are compared modulo 64.
  function automatic bit act_field_ok(int value, int at_read, int at_take, bit settled);
    if (settled) return value == at_take % ACT_FIELD_MOD;
    return ((value - at_read) % ACT_FIELD_MOD + ACT_FIELD_MOD) % ACT_FIELD_MOD <= at_take - at_read;
  endfunction

  // ==========================================================================
  // Post-delivery chain: disp job, act write, then buffer release
  // ==========================================================================
  task automatic post_chain(int flow, int handle, int start_epoch);
    int delay;
    int target;
    if (epoch != start_epoch) return;
    chains_open++;
    if (!flow_read_only(flow) && $urandom_range(0, 99) < disp_percent) begin
      target = disp_pin_issued;
      disp_pin_issued++;
      disp_op_queue.push_back('{handle: handle, op: EL_FCOP_PIN});
      handle_pinned(handle);
      disp_job_queue.push_back('{flow: flow, handle: handle});
      while (disp_pin_accepted <= target && epoch == start_epoch) @(negedge clk);
    end
    delay = $urandom_range(0, unpin_delay);
    repeat (delay) @(negedge clk);
    if (flow < 8 && flow % 2 == 0) begin
      while (pins_frozen) @(negedge clk);
    end
    if (epoch != start_epoch) return;
    chains_open--;
    if (!flow_read_only(flow) && $urandom_range(0, 99) < act_percent) begin
      act_job_queue.push_back('{flow: flow, handle: handle});
    end else begin
      unpin_queue.push_back(handle);
    end
  endtask

  // ==========================================================================
  // Stub el_tcp
  // ==========================================================================
  typedef struct {
    logic [EL_PKT_W-1:0] record;
    int                  handle;
    logic [EL_CTX_W-1:0] ctx;
    logic [EL_LKS_W-1:0] status;
  } delivery_t;

  delivery_t tcp_inbox[$];

  typedef struct {
    int flow;
    int serial;
    int status;
    int cause;
  } outcome_t;

  outcome_t  delivered_log[$];

  // Flows that el_tcp, el_disp and el_act never write in the clean_evict test
  function automatic bit flow_read_only(int flow);
    return test_name == "clean_evict" && flow % 2 == 1;
  endfunction
  delivery_t side_lane[int][$];
  int        delivered;
  int        timers_seen;
  int        reinjects_left[int];

  always @(posedge clk) begin
    if (rst_n && tcp_valid && tcp_ready) begin
      record_take(int'(tcp_pkt[EL_PKT_ACK_LSB+:32]));
      tcp_inbox.push_back('{record: tcp_pkt, handle: int'(tcp_flow), ctx: tcp_ctx,
                            status: tcp_status});
    end
    if (rst_n && tcp_rsm_valid && tcp_rsm_ready) begin
      record_take(int'(tcp_rsm_pkt[EL_PKT_ACK_LSB+:32]));
      tcp_inbox.push_back('{record: tcp_rsm_pkt, handle: int'(tcp_rsm_flow), ctx: tcp_rsm_ctx,
                            status: EL_LKS_HIT});
    end
  end

  function automatic int field(logic [EL_PKT_W-1:0] record, int lsb, int width);
    logic [EL_PKT_W-1:0] shifted;
    shifted = record >> lsb;
    return int'(shifted[31:0] & 32'((64'd1 << width) - 1));
  endfunction

  // Checks and updates of one tracked record, in flow order
  task automatic tcp_apply(int flow, delivery_t item);
    int tag;
    int kind;
    int serial;
    tag    = field(item.record, EL_PKT_ACK_LSB, 32);
    kind   = tag_kind[tag];
    serial = field(item.record, EL_PKT_SEQ_LSB, 32);
    if (kind == KIND_PKT) begin
      if (serial != flow_next[flow]) begin
        fail($sformatf("flow %0d: record %0d arrived, %0d expected", flow, serial,
                       flow_next[flow]));
      end
      flow_next[flow] = serial + 1;
    end
    if (!tag_read[tag]) begin
      fail($sformatf("flow %0d: record %0d delivered without a context read", flow, serial));
    end else begin
      if (!field_ok(int'(item.ctx[31:0]), tag_tcp_seen[tag], tag_tcp_take[tag],
                    tag_settled[tag])) begin
        fail($sformatf("flow %0d: el_tcp field %0d, %0d accepted before the read, %0d before the take",
                       flow, item.ctx[31:0], tag_tcp_seen[tag], tag_tcp_take[tag]));
      end
      if (!act_field_ok(int'(item.ctx[EL_CTX_ACT_LSB+:ACT_FIELD_W]), tag_act_seen[tag],
                        tag_act_take[tag], tag_settled[tag])) begin
        fail($sformatf("flow %0d: el_act field %0d, %0d accepted before the read, %0d before the take",
                       flow, item.ctx[EL_CTX_ACT_LSB+:ACT_FIELD_W], tag_act_seen[tag] % ACT_FIELD_MOD,
                       tag_act_take[tag] % ACT_FIELD_MOD));
      end
      if (!field_ok(int'(item.ctx[EL_CTX_STATES0_LSB+:32]), tag_disp_seen[tag],
                    tag_disp_take[tag], tag_settled[tag])) begin
        fail($sformatf("flow %0d: el_disp field %0d, %0d accepted before the read, %0d before the take",
                       flow, item.ctx[EL_CTX_STATES0_LSB+:32], tag_disp_seen[tag],
                       tag_disp_take[tag]));
      end
    end
    if (item.status == EL_LKS_NEW && tcp_count[flow] != 0) begin
      fail($sformatf("flow %0d: status NEW for a flow with %0d updates", flow, tcp_count[flow]));
    end
    if (flow_read_only(flow)) return;
    tcp_count[flow]++;
    tcp_ctx_send(flow, item.handle, tcp_count[flow]);
  endtask

  task automatic tcp_record(delivery_t item);
    int tag;
    int flow;
    int kind;
    int ptype;
    int handle;
    bit syn;
    int count;
    delivery_t held;
    int record_epoch;
    record_epoch = epoch;
    ptype  = field(item.record, EL_PKT_PTYPE_LSB, EL_PTYPE_W);
    handle = item.handle;
    delivered++;

    // Pseudo-packets: el_tcp releases their pin at once
    if (ptype == int'(EL_PTYPE_HOLD_TMO) || ptype == int'(EL_PTYPE_IDLE_TMO) ||
        ptype == int'(EL_PTYPE_AGE_LOAD)) begin
      timers_seen++;
      if (item.status == EL_LKS_HIT || item.status == EL_LKS_NEW) begin
        handle_pinned(handle);
        if (ptype != int'(EL_PTYPE_AGE_LOAD)) timer_record(item);
        if (ptype == int'(EL_PTYPE_HOLD_TMO) && hold_release) hold_end(item);
        tcp_op_send(handle, EL_FCOP_UNPIN);
        handle_unpinned(handle, "pseudo");
      end else if (ptype == int'(EL_PTYPE_HOLD_TMO) && hold_release) begin
        // a lookup of an off-chip timer that met no flow, dropped by el_tcp
        age_refused += (item.status == EL_LKS_ABSENT) ? 1 : 0;
      end else if (ptype != int'(EL_PTYPE_AGE_LOAD)) begin
        fail("timer record without a flow");
      end else if (item.status == EL_LKS_FULL && handle == EL_FTQ_FULL_ERROR) begin
        age_errors++;
      end else begin
        age_refused++;
      end
      return;
    end

    tag  = field(item.record, EL_PKT_ACK_LSB, 32);
    flow = tag_flow[tag];
    kind = tag_kind[tag];
    if (kind == KIND_PKT && fkey_accept_cycle.exists(tag)) begin
      if (cycle - fkey_accept_cycle[tag] > fill_wait_max)
        fill_wait_max = cycle - fkey_accept_cycle[tag];
      fkey_accept_cycle.delete(tag);
    end
    syn  = item.record[EL_PKT_FLAGS_LSB+EL_TCPF_SYN];

    if (kind == KIND_PKT)
      delivered_log.push_back('{flow: flow, serial: field(item.record, EL_PKT_SEQ_LSB, 32),
                                status: int'(item.status),
                                cause: (item.status == EL_LKS_FULL) ? handle : 0});

    // The flow field of a FULL record holds its cause, of an ABSENT record zero
    if (item.status == EL_LKS_FULL || item.status == EL_LKS_ABSENT) begin
      if (kind != KIND_PKT) fail("re-injected record without a flow");
      if (item.status == EL_LKS_ABSENT && handle != 0)
        fail($sformatf("flow %0d: ABSENT record with flow field %0d", flow, handle));
      if (item.status == EL_LKS_FULL && handle != EL_FTQ_FULL_REFUSED &&
          handle != EL_FTQ_FULL_ERROR)
        fail($sformatf("flow %0d: FULL record with flow field %0d", flow, handle));
      if (item.status == EL_LKS_FULL && handle == EL_FTQ_FULL_ERROR) begin
        if (!errors_owed.exists(flow) || errors_owed[flow] == 0)
          fail($sformatf("flow %0d: record %0d failed without an error answer of its own lookup",
                         flow, field(item.record, EL_PKT_SEQ_LSB, 32)));
        else errors_owed[flow]--;
        error_records[flow] = (error_records.exists(flow) ? error_records[flow] : 0) + 1;
      end else if (!refusals_owed.exists(flow) || refusals_owed[flow] == 0)
        fail($sformatf("flow %0d: record %0d refused without a refusal of its own lookup", flow,
                       field(item.record, EL_PKT_SEQ_LSB, 32)));
      else refusals_owed[flow]--;
      if (field(item.record, EL_PKT_SEQ_LSB, 32) != flow_next[flow]) begin
        fail($sformatf("flow %0d: untracked record %0d, %0d expected", flow,
                       field(item.record, EL_PKT_SEQ_LSB, 32), flow_next[flow]));
      end
      flow_next[flow]++;
      refused_seen++;
      if (refused_seen < 4) $display("[%0d] flow %0d refused, status %0d", cycle, flow, item.status);
      return;
    end

    // Same flow, same handle while pinned
    handle_pinned(handle);
    if (flow_handle[flow] >= 0 && flow_handle[flow] != handle &&
        handle_pins[flow_handle[flow]] > 0 && flow_of_handle[flow_handle[flow]] == flow) begin
      fail($sformatf("flow %0d: handle %0d while handle %0d is pinned", flow, handle,
                     flow_handle[flow]));
    end
    if (flow_of_handle.exists(handle) && flow_of_handle[handle] != flow &&
        handle_pins[handle] > 1) begin
      fail($sformatf("handle %0d: flow %0d delivered while flow %0d holds it", handle, flow,
                     flow_of_handle[handle]));
    end
    flow_handle[flow] = handle;
    flow_of_handle[handle] = flow;

    // Already past the lookup of a parked flow: side lane
    if (kind == KIND_PKT && flow_parked[flow]) begin
      side_lane[flow].push_back(item);
      cover_side_lane++;
      return;
    end

    tcp_apply(flow, item);
    if (in_reset) return;

    if (kind == KIND_REINJECT) begin
      reinjects_left[flow]--;
      if (reinjects_left[flow] == 0) begin
        while (side_lane[flow].size() > 0) begin
          held = side_lane[flow].pop_front();
          tcp_apply(flow, held);
          if (epoch != record_epoch) return;
          fork
            post_chain(flow, held.handle, record_epoch);
          join_none
        end
        flow_parked[flow] = 1'b0;
        parks_active--;
        tcp_op_send(handle, EL_FCOP_UNPARK);
        tcp_op_send(handle, EL_FCOP_UNPIN);
        handle_unpinned(handle, "unpark");
      end
    end else if (syn && flow_closing[flow]) begin
      tcp_op_send(handle, EL_FCOP_REOPEN);
      flow_closing[flow] = 1'b0;
    end else if (!flow_closing[flow] && parks_active < TCP_PARKS &&
                 $urandom_range(0, 99) < park_percent) begin
      parks_active++;
      tcp_op_send(handle, EL_FCOP_PIN);
      handle_pinned(handle);
      tcp_op_send(handle, EL_FCOP_PARK);
      flow_parked[flow] = 1'b1;
      parks_done++;
      count = $urandom_range(1, 3);
      reinjects_left[flow] = count;
      for (int index = 0; index < count; index++) begin
        reinject_queue.push_back('{handle: handle,
                                   record: make_record(flow, 0, KIND_REINJECT,
                                                       EL_PTYPE_REINJECT, 1'b0)});
      end
    end else if (!flow_closing[flow] && $urandom_range(0, 99) < close_percent) begin
      flow_aged[flow] = $urandom_range(0, 1) == 1;
      tcp_op_send(handle, flow_aged[flow] ? EL_FCOP_AGE : EL_FCOP_CLOSE);
      flow_closing[flow] = 1'b1;
      closes_done++;
    end

    if (epoch != record_epoch) return;
    fork
      post_chain(flow, handle, record_epoch);
    join_none
  endtask

  int parks_done;
  int parks_active;
  bit in_reset;
  int epoch;
  int closes_done;
  int refused_seen;
  int ops_pending_tcp;

  initial begin : tcp_stub
    delivery_t item;
    tcp_ready     = 1'b0;
    tcp_rsm_ready = 1'b0;
    tcp_op_valid  = 1'b0;
    tcp_ctx_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (tcp_inbox.size() > 0 && !in_reset) begin
        tcp_ready = 1'b0;
        tcp_rsm_ready = 1'b0;
        item = tcp_inbox.pop_front();
        tcp_record(item);
        last_progress = cycle;
      end else begin
        // el_tcp takes one record a cycle, el_rsm records first
        tcp_rsm_ready = rst_n && ($urandom_range(0, 99) < ready_percent);
        tcp_ready = rst_n && ($urandom_range(0, 99) < ready_percent) &&
            !(tcp_rsm_valid && tcp_rsm_ready) && ((tcp_pace == 0) || (cycle % tcp_pace == 0));
      end
    end
  end
