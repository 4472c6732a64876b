// ============================================================================
// tb_el_fcache_table.svh : behavioral flow table and DRAM slots
// ============================================================================

  // ==========================================================================
  // Table contents, by flow of the test
  // ==========================================================================
  bit                  table_live   [int];
  int                  table_slot   [int];
  logic [EL_CTX_W-1:0] table_ctx    [int];
  bit                  table_onchip [int];
  int                  slot_flow    [int];
  int                  slot_next;
  int                  lookups_seen;
  int                  writes_seen;
  int                  deletes_seen;
  int                  refused_made;
  int                  clean_drops;

  // Dirty expectation of an on-chip flow: a NEW fill or any accepted context
  // write since its install must be written back. A context taken back from
  // the victim buffer is clean, as the write-back queued ahead of it carries it.
  bit                  flow_dirty   [int];
  bit                  victim_expect[int];
  int                  victim_flow  [int];
  int                  age_refused;
  int                  age_errors;
  // refusals answered and not yet delivered, and forced refusals
  int                  refusals_owed[int];
  int                  force_full   [int];
  // answers forced on the next lookups of a flow, error answers given,
  // those not yet delivered and records delivered with them
  localparam int FORCE_NONE = 0;
  localparam int FORCE_FULL = 1;
  localparam int FORCE_ERROR = 2;
  int                  force_answer [int][$];
  int                  error_percent;
  int                  error_answers[int];
  int                  errors_owed  [int];
  int                  error_records[int];
  bit                  lookup_creates[int][$];

  // flow of a key
  function automatic int flow_of_key(logic [EL_KEY_W-1:0] key);
    return int'(key[31:0]);
  endfunction

  // a context without the timer entry index that the cache keeps in it
  function automatic logic [EL_CTX_W-1:0] unstamped(logic [EL_CTX_W-1:0] ctx);
    ctx[EL_FC_STAMP_LOW_LSB+:7] = '0;
    ctx[EL_FC_STAMP_MID_LSB+:5] = '0;
    ctx[EL_FC_STAMP_ACT_LSB+:2] = '0;
    ctx[EL_FC_STAMP_TOP]        = 1'b0;
    return ctx;
  endfunction

  typedef struct {
    int                   ready_at;
    int                   flow;
    logic [EL_FTQ_KIND_W-1:0] kind;
    logic [EL_FTQ_TAG_W-1:0]  tag;
    logic [EL_LKS_W-1:0]      status;
    logic [EL_SLOT_W-1:0]     slot;
    logic [EL_CTX_W-1:0]      ctx;
  } answer_t;

  answer_t answers[$];

  // ==========================================================================
  // Requests, applied in arrival order
  // ==========================================================================
  always @(posedge clk) begin
    answer_t answer;
    int flow;
    int forced;
    if (rst_n && ftbl_req_valid && ftbl_req_ready) begin
      answer.kind     = ftbl_req_kind;
      answer.tag      = ftbl_req_tag;
      answer.status   = EL_LKS_HIT;
      answer.slot     = '0;
      answer.ctx      = '0;
      answer.ready_at = cycle + (latency_fixed ? table_latency :
                                 $urandom_range(table_latency / 2, table_latency));
      case (ftbl_req_kind)
        EL_FTQ_LOOKUP: begin
          lookups_seen++;
          flow = flow_of_key(ftbl_req_key);
          answer.flow = flow;
          if (ftbl_req_fp != flow_fp[flow] || ftbl_req_bucket1 != flow_bucket1[flow] ||
              ftbl_req_bucket2 != flow_bucket2[flow])
            fail($sformatf("flow %0d: lookup with wrong buckets or fingerprint", flow));
          if (table_onchip.exists(flow) && table_onchip[flow])
            fail($sformatf("flow %0d: lookup while the cache owns the flow", flow));
          lookup_creates[flow].push_back(ftbl_req_create);
          forced = (force_answer.exists(flow) && force_answer[flow].size() > 0) ?
              force_answer[flow].pop_front() : FORCE_NONE;
          if (forced == FORCE_NONE && $urandom_range(0, 99) < error_percent) forced = FORCE_ERROR;
          if (forced == FORCE_ERROR) begin
            answer.status = EL_LKS_FULL;
            answer.slot   = EL_SLOT_W'(EL_FTQ_FULL_ERROR);
            error_answers[flow] = (error_answers.exists(flow) ? error_answers[flow] : 0) + 1;
            errors_owed[flow] = (errors_owed.exists(flow) ? errors_owed[flow] : 0) + 1;
          end else if (table_live.exists(flow) && table_live[flow]) begin
            answer.status = EL_LKS_HIT;
            answer.slot   = EL_SLOT_W'(table_slot[flow]);
            answer.ctx    = table_ctx[flow];
            table_onchip[flow] = 1'b1;
            flow_dirty[flow] = 1'b0;
          end else if (!ftbl_req_create) begin
            answer.status = EL_LKS_ABSENT;
          end else if (forced == FORCE_FULL || (force_full.exists(flow) && force_full[flow] > 0) ||
                       $urandom_range(0, 99) < refuse_percent) begin
            answer.status = EL_LKS_FULL;
            if (force_full.exists(flow) && force_full[flow] > 0) force_full[flow]--;
            refused_made++;
          end else begin
            table_live[flow]   = 1'b1;
            table_slot[flow]   = slot_next;
            slot_flow[slot_next] = flow;
            slot_next++;
            table_ctx[flow]    = '0;
            table_onchip[flow] = 1'b1;
            answer.status      = EL_LKS_NEW;
            answer.slot        = EL_SLOT_W'(table_slot[flow]);
            flow_dirty[flow]   = 1'b1;
            tcp_count[flow]    = 0;
            act_count[flow]    = 0;
            disp_count[flow]   = 0;
            tcp_accepted[flow] = 0;
            act_accepted[flow] = 0;
            disp_accepted[flow] = 0;
          end
          if ((answer.status == EL_LKS_FULL && answer.slot == EL_SLOT_W'(EL_FTQ_FULL_REFUSED)) ||
              answer.status == EL_LKS_ABSENT)
            refusals_owed[flow] = (refusals_owed.exists(flow) ? refusals_owed[flow] : 0) + 1;
        end
        EL_FTQ_WRITE: begin
          writes_seen++;
          answer.ready_at = cycle + (latency_fixed ? ack_latency :
                                     $urandom_range(ack_latency / 2, ack_latency));
          if (!slot_flow.exists(int'(ftbl_req_slot))) begin
            fail($sformatf("write-back to slot %0d that holds no flow", ftbl_req_slot));
          end else begin
            flow = slot_flow[int'(ftbl_req_slot)];
            answer.flow = flow;
            if (!table_live[flow] || ftbl_req_fp != flow_fp[flow])
              fail($sformatf("flow %0d: write-back to a slot it does not own", flow));
            if (!victim_expect[int'(ftbl_req_tag[EL_FC_VICTIM_W-1:0])])
              fail($sformatf("flow %0d: write-back of a way without an update", flow));
            table_ctx[flow]    = ftbl_req_ctx;
            table_onchip[flow] = 1'b0;
          end
        end
        default: begin
          deletes_seen++;
          if (!slot_flow.exists(int'(ftbl_req_slot))) begin
            fail($sformatf("delete of slot %0d that holds no flow", ftbl_req_slot));
          end else begin
            flow = slot_flow[int'(ftbl_req_slot)];
            answer.flow = flow;
            if (!table_live[flow] || ftbl_req_fp != flow_fp[flow])
              fail($sformatf("flow %0d: delete of a slot it does not own", flow));
            if (ftbl_req_create != (flow_aged.exists(flow) && flow_aged[flow]))
              fail($sformatf("flow %0d: delete does not carry its aging mark", flow));
            if (handle_pins.exists(int'(ftbl_req_tag)) && handle_pins[int'(ftbl_req_tag)] != 0)
              fail($sformatf("flow %0d: deleted with %0d pins", flow,
                             handle_pins[int'(ftbl_req_tag)]));
            table_live[flow]   = 1'b0;
            table_onchip[flow] = 1'b0;
            slot_flow.delete(int'(ftbl_req_slot));
            flow_closing[flow] = 1'b0;
          end
        end
      endcase
      answers.push_back(answer);
    end
  end

  // ==========================================================================
  // Evictions without a write-back: the context must equal the table's
  // ==========================================================================
  always @(posedge clk) begin
    int flow;
    int slot;
    int victim;
    if (rst_n && u_dut.ack_local) begin
      victim = int'(u_dut.wb_victim);
      slot   = int'(u_dut.reqq_head[EL_FCF_SLOT_LSB+:EL_SLOT_W]);
      clean_drops++;
      if (!slot_flow.exists(slot)) begin
        fail($sformatf("eviction without a write-back of slot %0d that holds no flow", slot));
      end else begin
        flow = slot_flow[slot];
        if (!table_live[flow] || victim_flow[victim] != flow)
          fail($sformatf("flow %0d: eviction without a write-back of another flow's slot", flow));
        if (victim_expect[victim])
          fail($sformatf("flow %0d: updated way evicted without a write-back", flow));
        if (unstamped(u_dut.u_ctx.u_victim_ram.g_flop.ram_memory[victim]) !==
            unstamped(table_ctx[flow]))
          fail($sformatf("flow %0d: context evicted without a write-back differs from the table",
                         flow));
        table_onchip[flow] = 1'b0;
      end
    end
  end

  // A holding victim given a new off-chip timer entry is written back to
  // leave its index in the table, even if clean.
  always @(posedge clk) begin
    if (rst_n && u_dut.stamp_valid && u_dut.stamp_dirty)
      victim_expect[int'(u_dut.stamp_victim)] = 1'b1;
  end

  // Expectation taken when the pipeline decides the eviction
  always @(posedge clk) begin
    int slot;
    if (rst_n && u_dut.u_pipe.l3_valid && u_dut.u_pipe.w_vic_we &&
        u_dut.u_pipe.w_vic_state == EL_FCV_WRITING) begin
      slot = int'(u_dut.u_pipe.w_vic_slot);
      if (slot_flow.exists(slot)) begin
        victim_expect[int'(u_dut.u_pipe.w_vic)] = flow_dirty[slot_flow[slot]];
        victim_flow[int'(u_dut.u_pipe.w_vic)]   = slot_flow[slot];
        flow_dirty[slot_flow[slot]] = 1'b0;
      end
    end
  end

  function automatic void flow_written(int flow);
    if (!in_reset) flow_dirty[flow] = 1'b1;
    flow_write_cycle[flow] = cycle;
  endfunction

  // ==========================================================================
  // Responses: each flow in order, flows free to pass each other
  // ==========================================================================
  logic rsp_taken;
  always @(posedge clk) rsp_taken <= ftbl_rsp_valid && ftbl_rsp_ready;

  function automatic int answer_pick();
    for (int index = 0; index < answers.size(); index++) begin
      bit earlier;
      earlier = 1'b0;
      for (int prior = 0; prior < index; prior++) begin
        if (answers[prior].flow == answers[index].flow) earlier = 1'b1;
      end
      if (!earlier && answers[index].ready_at <= cycle) return index;
    end
    return -1;
  endfunction

  initial begin : table_responder
    int pick;
    answer_t answer;
    ftbl_rsp_valid = 1'b0;
    forever begin
      @(negedge clk);
      pick = answer_pick();
      if (rst_n && pick >= 0) begin
        answer = answers[pick];
        answers.delete(pick);
        ftbl_rsp_valid  = 1'b1;
        ftbl_rsp_kind   = answer.kind;
        ftbl_rsp_tag    = answer.tag;
        ftbl_rsp_status = answer.status;
        ftbl_rsp_slot   = answer.slot;
        ftbl_rsp_ctx    = answer.ctx;
        do @(negedge clk); while (!rsp_taken && !in_reset);
        ftbl_rsp_valid = 1'b0;
      end
    end
  end

  initial begin : table_request_ready
    ftbl_req_ready = 1'b0;
    forever begin
      @(negedge clk);
      ftbl_req_ready = rst_n && ($urandom_range(0, 99) < ready_percent);
    end
  end

  // ==========================================================================
  // Probes: a pinned flow is on chip, a flow never looked up is not
  // ==========================================================================
  int probes_sent;
  int probes_answered;
  int probe_expect[$];
  logic probe_taken;
  always @(posedge clk) probe_taken <= ftbl_probe_valid && ftbl_probe_ready;

  always @(posedge clk) begin
    int expect_hit;
    if (rst_n && ftbl_probe_rvalid) begin
      probes_answered++;
      if (probe_expect.size() == 0) begin
        fail("probe answer without a probe");
      end else begin
        expect_hit = probe_expect.pop_front();
        if (expect_hit >= 0 && ftbl_probe_hit != expect_hit[0])
          fail($sformatf("probe answered %0d, %0d expected", ftbl_probe_hit, expect_hit));
      end
    end
  end

  task automatic probe_send(logic [EL_FP_W-1:0] fp, int slot, int expect_hit);
    ftbl_probe_valid = 1'b1;
    ftbl_probe_fp    = fp;
    ftbl_probe_slot  = EL_SLOT_W'(slot);
    do @(negedge clk); while (!probe_taken && !in_reset);
    ftbl_probe_valid = 1'b0;
    probe_expect.push_back(expect_hit);
    probes_sent++;
  endtask

  // ==========================================================================
  // AGE_LOAD and hold-load pseudo-packets
  // ==========================================================================
  // A hold load reads the flow's slot after the table latency. A flow whose
  // last written context holds segments is loaded as HOLD_TMO with the aux
  // of the request; any other slot drops the request, as el_ftbl does.
  typedef struct {
    int                  flow;
    bit                  hold;
    bit                  dir;
    logic [EL_AUX_W-1:0] aux;
  } age_item_t;

  typedef struct {
    int                  ready_at;
    int                  slot;
    bit                  dir;
    logic [EL_AUX_W-1:0] aux;
  } hold_item_t;

  int         ages_sent;
  int         ages_done;
  bit         age_busy;
  int         hold_loads;
  int         hold_drops;
  int         hold_request_last[int];
  age_item_t  age_queue [$];
  hold_item_t hold_queue[$];
  logic       age_taken;
  always @(posedge clk) age_taken <= ftbl_age_valid && ftbl_age_ready;

  assign ftbl_hold_ready = rst_n;

  function automatic bit table_holds(int flow);
    return table_live.exists(flow) && table_live[flow] &&
        ((table_ctx[flow][EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] != 4'd0) ||
         (table_ctx[flow][EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4] != 4'd0));
  endfunction

  always @(posedge clk) begin
    hold_item_t item;
    if (rst_n && ftbl_hold_valid && ftbl_hold_ready) begin
      item.ready_at = cycle + 2 * table_latency;
      item.slot     = int'(ftbl_hold_slot);
      item.dir      = ftbl_hold_dir;
      item.aux      = ftbl_hold_aux;
      hold_queue.push_back(item);
      hold_request_last[item.slot] = cycle;
    end
    if (hold_queue.size() > 0 && hold_queue[0].ready_at <= cycle) begin
      item = hold_queue.pop_front();
      if (slot_flow.exists(item.slot) && table_holds(slot_flow[item.slot])) begin
        hold_loads++;
        age_queue.push_back('{flow: slot_flow[item.slot], hold: 1'b1, dir: item.dir,
                              aux: item.aux});
      end else begin
        hold_drops++;
      end
    end
  end

  initial begin : age_driver
    age_item_t item;
    ftbl_age_valid = 1'b0;
    ftbl_age_hold  = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && !in_reset && age_queue.size() > 0) begin
        item = age_queue.pop_front();
        age_busy         = 1'b1;
        ftbl_age_valid   = 1'b1;
        ftbl_age_key     = flow_key[item.flow];
        ftbl_age_bucket1 = flow_bucket1[item.flow];
        ftbl_age_bucket2 = flow_bucket2[item.flow];
        ftbl_age_fp      = flow_fp[item.flow];
        ftbl_age_hold    = item.hold;
        ftbl_age_dir     = item.dir;
        ftbl_age_aux     = item.aux;
        do @(negedge clk); while (!age_taken && !in_reset);
        ftbl_age_valid = 1'b0;
        ftbl_age_hold  = 1'b0;
        age_busy       = 1'b0;
        ages_done++;
      end
    end
  end

  task automatic age_send(int flow);
    int target;
    target = ages_done + age_queue.size() + int'(age_busy) + 1;
    age_queue.push_back('{flow: flow, hold: 1'b0, dir: 1'b0, aux: '0});
    while (ages_done < target && !in_reset) @(negedge clk);
    ages_sent++;
  endtask
