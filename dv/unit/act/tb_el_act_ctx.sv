// ============================================================================
// tb_el_act_ctx.sv : drop records through the context store
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"
`include "el_rsm_defs.vh"

// Model variables update immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
// The fill, victim and sweep outputs of the store stay open.
/* verilator lint_off PINCONNECTEMPTY */
// Only the client ports of the context store are driven and checked.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module tb_el_act_ctx;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int FLOWS      = 16;
  localparam int OPERATIONS = 6000;
  localparam int WATCHDOG   = 400000;
  localparam int RULE_DROP  = 1;
  localparam int RULE_BLOCK = 2;
  localparam logic [63:0] TCP_BYTES = 64'h0F3F_FFFF_0000_FFFF;
  localparam int ACT_BYTE   = EL_CTX_ACT_LSB / 8;
  localparam int EPOCH_BYTE = EL_CTX_EPOCH_LSB / 8;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                     clk;
  logic                     rst_n;
  logic                     dfa_valid;
  logic                     dfa_ready;
  logic [   EL_MATCH_W-1:0] dfa_match;
  logic                     disp_valid;
  logic                     disp_ready;
  logic [    EL_DONE_W-1:0] disp_done;
  logic                     pbuf_valid;
  logic [  EL_PKT_ID_W-1:0] pbuf_pkt;
  logic [ EL_VERDICT_W-1:0] pbuf_verdict;
  logic                     act_valid;
  logic                     act_ready;
  logic [    EL_FLOW_W-1:0] act_flow;
  logic [   EL_EPOCH_W-1:0] act_epoch;
  logic [EL_CTX_MASK_W-1:0] act_mask;
  logic [     EL_CTX_W-1:0] act_data;
  logic                     evq_valid;
  logic [   EL_EVENT_W-1:0] evq_event;
  logic                     ald_valid;
  logic                     ald_ready;
  logic [    EL_WORD_W-1:0] ald_data;
  logic [              3:0] act_cnt;
  logic                     act_idle;

  logic                     tcp_valid;
  logic                     tcp_ready;
  logic [    EL_FLOW_W-1:0] tcp_flow;
  logic [EL_CTX_MASK_W-1:0] tcp_mask;
  logic [     EL_CTX_W-1:0] tcp_data;
  logic                     read_valid;
  logic                     read_ready;
  logic [    EL_FLOW_W-1:0] read_flow;
  logic                     read_rvalid;
  logic [     EL_CTX_W-1:0] read_rdata;
  logic                     cmd_valid;
  logic                     rsm_cmd_valid;
  logic [     EL_FCQ_W-1:0] cmd_data;
  logic [              3:0] cmd_count;
  logic [EL_RSM_FC_QUEUE_W-1:0] rsm_count;
  logic                     dlv_valid;
  logic                     dlv_ready;
  logic [     EL_PKT_W-1:0] dlv_pkt;
  logic [    EL_FLOW_W-1:0] dlv_flow;
  logic [     EL_CTX_W-1:0] dlv_ctx;
  logic [     EL_LKS_W-1:0] dlv_status;
  logic                     rsm_dlv_valid;
  logic                     rsm_dlv_ready;
  logic [    EL_FLOW_W-1:0] rsm_dlv_flow;
  logic [     EL_CTX_W-1:0] rsm_dlv_ctx;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Design
  // ==========================================================================
  el_act u_act (
      .clk         (clk),
      .rst_n       (rst_n),
      .dfa_valid   (dfa_valid),
      .dfa_ready   (dfa_ready),
      .dfa_match   (dfa_match),
      .disp_valid  (disp_valid),
      .disp_ready  (disp_ready),
      .disp_done   (disp_done),
      .pbuf_valid  (pbuf_valid),
      .pbuf_ready  (1'b1),
      .pbuf_pkt    (pbuf_pkt),
      .pbuf_verdict(pbuf_verdict),
      .fc_ctx_valid(act_valid),
      .fc_ctx_ready(act_ready),
      .fc_ctx_flow (act_flow),
      .fc_ctx_epoch(act_epoch),
      .fc_ctx_mask (act_mask),
      .fc_ctx_data (act_data),
      .evq_valid   (evq_valid),
      .evq_ready   (1'b1),
      .evq_event   (evq_event),
      .fill_valid  (1'b0),
      .fill_flow   ({EL_FLOW_W{1'b0}}),
      .ald_valid   (ald_valid),
      .ald_ready   (ald_ready),
      .ald_gen     (1'b0),
      .ald_addr    (6'd0),
      .ald_data    (ald_data),
      .cnt_inc     (act_cnt),
      .idle        (act_idle)
  );

  el_fcache_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (1'b1),
      .cmd_valid         (cmd_valid),
      .rsm_cmd_valid     (rsm_cmd_valid),
      .cmd_data          (cmd_data),
      .cmd_count         (cmd_count),
      .rsm_count         (rsm_count),
      .sweep_count       (),
      .tcp_ctx_valid     (tcp_valid),
      .tcp_ctx_ready     (tcp_ready),
      .tcp_ctx_flow      (tcp_flow),
      .tcp_ctx_mask      (tcp_mask),
      .tcp_ctx_data      (tcp_data),
      .disp_ctx_valid    (read_valid),
      .disp_ctx_ready    (read_ready),
      .disp_ctx_write    (1'b0),
      .disp_ctx_flow     (read_flow),
      .disp_ctx_mask     ({EL_CTX_MASK_W{1'b0}}),
      .disp_ctx_data     ({EL_CTX_W{1'b0}}),
      .disp_ctx_rvalid   (read_rvalid),
      .disp_ctx_rdata    (read_rdata),
      .act_ctx_valid     (act_valid),
      .act_ctx_ready     (act_ready),
      .act_ctx_record    (1'b1),
      .act_ctx_flow      (act_flow),
      .act_ctx_epoch     (act_epoch),
      .act_ctx_mask      (act_mask),
      .act_ctx_data      (act_data),
      .tcp_valid         (dlv_valid),
      .tcp_ready         (dlv_ready),
      .tcp_pkt           (dlv_pkt),
      .tcp_flow          (dlv_flow),
      .tcp_ctx           (dlv_ctx),
      .tcp_status        (dlv_status),
      .tcp_rsm_valid     (rsm_dlv_valid),
      .tcp_rsm_ready     (rsm_dlv_ready),
      .tcp_rsm_pkt       (),
      .tcp_rsm_flow      (rsm_dlv_flow),
      .tcp_rsm_ctx       (rsm_dlv_ctx),
      .fill_we           (1'b0),
      .fill_miss         ({EL_FC_MISS_W{1'b0}}),
      .fill_ctx          ({EL_CTX_W{1'b0}}),
      .fill_read         (),
      .fill_read_index   (),
      .wb_read           (1'b0),
      .wb_victim         ({EL_FC_VICTIM_W{1'b0}}),
      .wb_grant          (),
      .wb_ctx            (),
      .victim_ready_valid(),
      .victim_ready_index(),
      .victim_ready_dirty(),
      .victim_lent_clear (),
      .victim_lent_index (),
      .sweep_valid       (),
      .sweep_flow        (),
      .sweep_fp          (),
      .sweep_ctx         (),
      .evict_valid       (),
      .evict_victim      (),
      .index_read_valid  (),
      .index_read_flow   (),
      .stamp_valid       (1'b0),
      .stamp_victim      ({EL_FC_VICTIM_W{1'b0}}),
      .stamp_index       ({EL_FC_HOLD_W{1'b0}}),
      .stamp_dirty       (1'b0),
      .install_valid     (),
      .install_flow      (),
      .install_stamp     (),
      .copy_busy         (),
      .idle              ()
  );

  // ==========================================================================
  // Reference contexts
  // ==========================================================================
  // The rules of a drop record and of an el_tcp write, as the interface
  // specification states them; applied in the order the store grants them.
  typedef struct {
    int          flow;
    int          dir;
    bit          block;
    logic [31:0] seq;
    logic [7:0]  epoch;
  } record_t;

  logic [EL_CTX_W-1:0] model_ctx[FLOWS];
  record_t             records_owed[$];
  int                  errors;
  int                  cycle;
  int                  reads_checked;
  int                  records_applied;
  int                  records_stale;
  int                  marks_kept;
  int                  marks_earlier;
  int                  tcp_marks_kept;
  int                  tcp_marks_earlier;
  int                  epoch_clears;
  int                  deliveries_checked;

  task automatic fail(input string what);
    $display("FAIL tb_el_act_ctx: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  function automatic logic [63:0] drop_bytes(input int dir);
    return 64'hF << ((dir != 0) ? EL_CTX_DROPSEQ1_LSB / 8 : EL_CTX_DROPSEQ0_LSB / 8);
  endfunction

  function automatic bit marked(input logic [EL_CTX_W-1:0] ctx, input int dir);
    if (dir != 0) return ctx[EL_CTX_ACT_LSB+EL_CTXA_DROPV1] || ctx[EL_CTX_TCP1_LSB+EL_TCPS_DROPV];
    return ctx[EL_CTX_ACT_LSB+EL_CTXA_DROPV0] || ctx[EL_CTX_TCP0_LSB+EL_TCPS_DROPV];
  endfunction

  function automatic logic [31:0] drop_seq(input logic [EL_CTX_W-1:0] ctx, input int dir);
    return ctx[((dir != 0) ? EL_CTX_DROPSEQ1_LSB : EL_CTX_DROPSEQ0_LSB)+:32];
  endfunction

  // serial arithmetic, modulo 2^32
  function automatic bit seq_before(input logic [31:0] value, input logic [31:0] mark);
    logic [31:0] difference = value - mark;
    return difference[31];
  endfunction

  function automatic void apply_record(input record_t r);
    logic [EL_CTX_W-1:0] ctx = model_ctx[r.flow];
    if (ctx[EL_CTX_EPOCH_LSB+:8] != r.epoch) begin
      records_stale++;
      return;
    end
    records_applied++;
    if (marked(ctx, r.dir) && !seq_before(r.seq, drop_seq(ctx, r.dir))) begin
      marks_kept++;
    end else begin
      if (marked(ctx, r.dir)) marks_earlier++;
      ctx[((r.dir != 0) ? EL_CTX_DROPSEQ1_LSB : EL_CTX_DROPSEQ0_LSB)+:32] = r.seq;
    end
    ctx[EL_CTX_ACT_LSB+((r.dir != 0) ? EL_CTXA_DROPV1 : EL_CTXA_DROPV0)] = 1'b1;
    if (r.block) ctx[EL_CTX_ACT_LSB+EL_CTXA_BLOCKED] = 1'b1;
    model_ctx[r.flow] = ctx;
  endfunction

  function automatic void apply_tcp(input int flow, input logic [63:0] mask,
                                    input logic [EL_CTX_W-1:0] data);
    logic [EL_CTX_W-1:0] ctx = model_ctx[flow];
    logic [7:0] act_after;
    if (mask[EPOCH_BYTE]) begin
      mask[ACT_BYTE] = 1'b1;
      epoch_clears++;
    end
    act_after = mask[ACT_BYTE] ? data[EL_CTX_ACT_LSB+:8] : ctx[EL_CTX_ACT_LSB+:8];
    for (int dir = 0; dir < 2; dir++) begin
      if (act_after[(dir != 0) ? EL_CTXA_DROPV1 : EL_CTXA_DROPV0] &&
          (mask & drop_bytes(dir)) != 64'd0) begin
        if (seq_before(drop_seq(data, dir), drop_seq(ctx, dir))) begin
          tcp_marks_earlier++;
        end else begin
          tcp_marks_kept++;
          mask = mask & ~drop_bytes(dir);
        end
      end
    end
    for (int b = 0; b < EL_CTX_MASK_W; b++) if (mask[b]) ctx[b*8+:8] = data[b*8+:8];
    model_ctx[flow] = ctx;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  logic [EL_CTX_W-1:0] read_expected;
  logic                read_pending;
  int                  read_pending_flow;

  // A queued delivery takes every write that reaches the bank while it
  // waits, so at its take it holds the writes granted up to two cycles
  // before; a write granted in the cycle before is merged a cycle later.
  logic [EL_CTX_W-1:0] model_lag[FLOWS];
  logic                late_tcp_valid;
  int                  late_tcp_flow;
  logic [63:0]         late_tcp_mask;
  logic [EL_CTX_W-1:0] late_tcp_data;
  logic                late_record_valid;
  record_t             late_record;

  task automatic check_delivery(input string port, input int flow, input logic [EL_CTX_W-1:0] ctx);
    deliveries_checked++;
    if (ctx !== model_lag[flow])
      fail($sformatf("flow %0d: %s delivery %h, expected %h", flow, port, ctx, model_lag[flow]));
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_el_act_ctx: watchdog, %0d records owed", records_owed.size());
      $fatal(1);
    end
    if (rst_n) begin
      if (read_rvalid) begin
        if (!read_pending) fail("read data without a read");
        else if (read_rdata !== read_expected)
          fail($sformatf("flow %0d: read %h, expected %h", read_pending_flow, read_rdata,
                         read_expected));
        reads_checked++;
      end
      read_pending = 1'b0;
      // a read sees every write granted before it; same-cycle writes go to
      // other banks
      if (read_valid && read_ready) begin
        read_pending      = 1'b1;
        read_pending_flow = int'(read_flow);
        read_expected     = model_ctx[int'(read_flow)];
      end
      if (dlv_valid && dlv_ready) begin
        if (dlv_status != EL_LKS_HIT) fail("delivery status");
        check_delivery("command", int'(dlv_flow), dlv_ctx);
      end
      if (rsm_dlv_valid && rsm_dlv_ready) check_delivery("el_rsm", int'(rsm_dlv_flow), rsm_dlv_ctx);
      model_lag = model_ctx;
      // A write that carries a drop mark spends a compare cycle before its
      // write half, so it reaches the queued deliveries a cycle later.
      if (late_tcp_valid) apply_tcp(late_tcp_flow, late_tcp_mask, late_tcp_data);
      if (late_record_valid) apply_record(late_record);
      late_tcp_valid    = 1'b0;
      late_record_valid = 1'b0;
      if (tcp_valid && tcp_ready) begin
        if ((tcp_mask & (drop_bytes(0) | drop_bytes(1))) != 64'd0) begin
          late_tcp_valid = 1'b1;
          late_tcp_flow  = int'(tcp_flow);
          late_tcp_mask  = tcp_mask;
          late_tcp_data  = tcp_data;
        end else begin
          apply_tcp(int'(tcp_flow), tcp_mask, tcp_data);
        end
      end
      if (act_valid && act_ready) begin
        if (records_owed.size() == 0) begin
          fail("drop record without a drop verdict");
        end else begin
          late_record = records_owed.pop_front();
          late_record_valid = 1'b1;
          if (int'(act_flow) != late_record.flow)
            fail($sformatf("record for flow %0d, expected %0d", act_flow, late_record.flow));
        end
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  logic tcp_taken;
  logic read_taken;
  logic dfa_taken;
  logic disp_taken;
  logic ald_taken;

  always @(posedge clk) begin
    tcp_taken  <= tcp_valid && tcp_ready;
    read_taken <= read_valid && read_ready;
    dfa_taken  <= dfa_valid && dfa_ready;
    disp_taken <= disp_valid && disp_ready;
    ald_taken  <= ald_valid && ald_ready;
  end

  task automatic tcp_write(input int flow, input logic [63:0] mask, input logic [EL_CTX_W-1:0] data);
    tcp_valid = 1'b1;
    tcp_flow  = EL_FLOW_W'(flow);
    tcp_mask  = mask;
    tcp_data  = data;
    do @(negedge clk); while (!tcp_taken);
    tcp_valid = 1'b0;
  endtask

  task automatic read(input int flow);
    read_valid = 1'b1;
    read_flow  = EL_FLOW_W'(flow);
    do @(negedge clk); while (!read_taken);
    read_valid = 1'b0;
  endtask

  // One match of a drop or block rule and the packet's done record; the
  // record is owed once the done record is taken.
  int packet_id;
  bit         block_valid[FLOWS];
  logic [7:0] block_epoch[FLOWS];
  int         frames_blocked;

  task automatic verdict(input int flow, input int dir, input bit block, input logic [31:0] seq,
                         input logic [7:0] epoch);
    record_t r;
    dfa_match = '0;
    dfa_match[EL_MATCH_PKT_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'(packet_id);
    dfa_match[EL_MATCH_FLOW_LSB+:EL_FLOW_W] = EL_FLOW_W'(flow);
    dfa_match[EL_MATCH_DIR_LSB] = dir[0];
    dfa_match[EL_MATCH_RULE_LSB+:EL_RULE_W] = EL_RULE_W'(block ? RULE_BLOCK : RULE_DROP);
    dfa_match[EL_MATCH_SOFF_LSB+:32] = seq;
    dfa_valid = 1'b1;
    do @(negedge clk); while (!dfa_taken);
    dfa_valid = 1'b0;
    disp_done = '0;
    disp_done[EL_DONE_PKT_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'(packet_id);
    disp_done[EL_DONE_FLOW_LSB+:EL_FLOW_W] = EL_FLOW_W'(flow);
    disp_done[EL_DONE_DIR_LSB] = dir[0];
    disp_done[EL_DONE_SEQ_LSB+:32] = seq;
    disp_done[EL_DONE_EPOCH_LSB+:EL_EPOCH_W] = epoch;
    r = '{flow: flow, dir: dir, block: block, seq: seq, epoch: epoch};
    // a frame behind a block of its flow and epoch gets no drop record
    if (block_valid[flow] && block_epoch[flow] == epoch) begin
      frames_blocked++;
    end else begin
      records_owed.push_back(r);
      if (block) begin
        block_valid[flow] = 1'b1;
        block_epoch[flow] = epoch;
      end
    end
    disp_valid = 1'b1;
    do @(negedge clk); while (!disp_taken);
    disp_valid = 1'b0;
    packet_id = (packet_id + 1) % 2048;
  endtask

  task automatic settle();
    do @(negedge clk); while (records_owed.size() != 0 || !act_idle);
    repeat (4) @(negedge clk);
  endtask

  function automatic logic [EL_CTX_W-1:0] random_ctx();
    logic [EL_CTX_W-1:0] value;
    for (int w = 0; w < EL_CTX_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic expect_field(input int flow, input int lsb, input int width, input logic [31:0] want,
                              input string what);
    logic [31:0] got;
    read(flow);
    got = 32'(read_rdata >> lsb) & ((width == 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1));
    if (got !== want) fail($sformatf("flow %0d: %s is %h, expected %h", flow, what, got, want));
  endtask

  task automatic new_connection(input int flow, input logic [7:0] epoch);
    logic [EL_CTX_W-1:0] data = random_ctx();
    data[EL_CTX_EPOCH_LSB+:8] = epoch;
    data[EL_CTX_ACT_LSB+:8] = 8'd0;
    data[EL_CTX_TCP0_LSB+EL_TCPS_DROPV] = 1'b0;
    data[EL_CTX_TCP1_LSB+EL_TCPS_DROPV] = 1'b0;
    tcp_write(flow, TCP_BYTES, data);
  endtask

  task automatic directed();
    logic [EL_CTX_W-1:0] data;

    // drops in both directions keep both bits and the first mark of each
    new_connection(1, 8'd7);
    verdict(1, 0, 1'b0, 32'h1000, 8'd7);
    verdict(1, 1, 1'b0, 32'h5000, 8'd7);
    verdict(1, 0, 1'b0, 32'h2000, 8'd7);
    settle();
    expect_field(1, EL_CTX_ACT_LSB, 8, 32'h6, "action byte after drops in both directions");
    expect_field(1, EL_CTX_DROPSEQ0_LSB, 32, 32'h1000, "DROPSEQ0 after a second drop");
    expect_field(1, EL_CTX_DROPSEQ1_LSB, 32, 32'h5000, "DROPSEQ1");

    // a block after a drop keeps the drop bit, and a frame behind the block
    // adds nothing
    new_connection(2, 8'd9);
    verdict(2, 1, 1'b0, 32'h7000, 8'd9);
    verdict(2, 0, 1'b1, 32'h3000, 8'd9);
    verdict(2, 0, 1'b0, 32'h2000, 8'd9);
    settle();
    expect_field(2, EL_CTX_ACT_LSB, 8, 32'h7, "action byte after a drop and a block");
    expect_field(2, EL_CTX_DROPSEQ0_LSB, 32, 32'h3000, "DROPSEQ0 of the block");

    // a record of the old connection after a new epoch is discarded
    new_connection(3, 8'd4);
    new_connection(3, 8'd5);
    verdict(3, 0, 1'b1, 32'h4000, 8'd4);
    settle();
    expect_field(3, EL_CTX_ACT_LSB, 8, 32'h0, "action byte after a stale block");
    verdict(3, 1, 1'b0, 32'h8000, 8'd5);
    settle();
    expect_field(3, EL_CTX_ACT_LSB, 8, 32'h4, "action byte after a drop of the new epoch");
    expect_field(3, EL_CTX_DROPSEQ1_LSB, 32, 32'h8000, "DROPSEQ1 of the new epoch");

    // a mark of el_tcp's own is kept, and el_tcp's mark yields to a rule drop
    new_connection(4, 8'd1);
    data = '0;
    data[EL_CTX_TCP0_LSB+EL_TCPS_DROPV] = 1'b1;
    data[EL_CTX_DROPSEQ0_LSB+:32] = 32'h0900;
    tcp_write(4, (64'h1 << (EL_CTX_TCP0_LSB / 8)) | drop_bytes(0), data);
    verdict(4, 0, 1'b0, 32'h0A00, 8'd1);
    verdict(4, 1, 1'b0, 32'h0B00, 8'd1);
    settle();
    expect_field(4, EL_CTX_DROPSEQ0_LSB, 32, 32'h0900, "DROPSEQ0 under el_tcp's mark");
    data = '0;
    data[EL_CTX_DROPSEQ1_LSB+:32] = 32'h0C00;
    tcp_write(4, drop_bytes(1), data);
    repeat (4) @(negedge clk);
    expect_field(4, EL_CTX_DROPSEQ1_LSB, 32, 32'h0B00, "DROPSEQ1 after a late el_tcp mark");

    // el_tcp's mark first, then the verdict of an earlier frame's rule drop:
    // the earlier mark replaces it, and a later rule drop leaves it
    new_connection(5, 8'd2);
    data = '0;
    data[EL_CTX_TCP0_LSB+EL_TCPS_DROPV] = 1'b1;
    data[EL_CTX_DROPSEQ0_LSB+:32] = 32'h0002_0000;
    tcp_write(5, (64'h1 << (EL_CTX_TCP0_LSB / 8)) | drop_bytes(0), data);
    verdict(5, 0, 1'b0, 32'h0001_F000, 8'd2);
    settle();
    expect_field(5, EL_CTX_DROPSEQ0_LSB, 32, 32'h0001_F000,
                 "DROPSEQ0 after an earlier rule drop behind el_tcp's mark");
    verdict(5, 0, 1'b0, 32'h0001_F800, 8'd2);
    settle();
    expect_field(5, EL_CTX_DROPSEQ0_LSB, 32, 32'h0001_F000, "DROPSEQ0 after a later rule drop");

    // a rule drop lands after el_tcp read the context: an earlier el_tcp
    // mark is written over it, a later one is not
    new_connection(6, 8'd3);
    verdict(6, 1, 1'b0, 32'h0000_5000, 8'd3);
    settle();
    data = '0;
    data[EL_CTX_TCP1_LSB+EL_TCPS_DROPV] = 1'b1;
    data[EL_CTX_DROPSEQ1_LSB+:32] = 32'h0000_4800;
    tcp_write(6, (64'h1 << (EL_CTX_TCP1_LSB / 8)) | drop_bytes(1), data);
    repeat (4) @(negedge clk);
    expect_field(6, EL_CTX_DROPSEQ1_LSB, 32, 32'h0000_4800, "DROPSEQ1 after an earlier el_tcp mark");
    data[EL_CTX_DROPSEQ1_LSB+:32] = 32'h0000_4C00;
    tcp_write(6, drop_bytes(1), data);
    repeat (4) @(negedge clk);
    expect_field(6, EL_CTX_DROPSEQ1_LSB, 32, 32'h0000_4800, "DROPSEQ1 after a later el_tcp mark");

    // the compare is serial across the wrap and at a half-range high difference
    new_connection(7, 8'd4);
    verdict(7, 0, 1'b0, 32'hFFFF_FF00, 8'd4);
    verdict(7, 0, 1'b0, 32'h0000_0100, 8'd4);
    settle();
    expect_field(7, EL_CTX_DROPSEQ0_LSB, 32, 32'hFFFF_FF00, "DROPSEQ0 kept across the wrap");
    verdict(7, 0, 1'b0, 32'hFFFF_FE00, 8'd4);
    settle();
    expect_field(7, EL_CTX_DROPSEQ0_LSB, 32, 32'hFFFF_FE00, "DROPSEQ0 earlier before the wrap");
    verdict(7, 1, 1'b0, 32'h8000_0010, 8'd4);
    verdict(7, 1, 1'b0, 32'h0000_0005, 8'd4);
    settle();
    expect_field(7, EL_CTX_DROPSEQ1_LSB, 32, 32'h8000_0010, "DROPSEQ1 at a half-range distance");
    verdict(7, 1, 1'b0, 32'h0000_0020, 8'd4);
    settle();
    expect_field(7, EL_CTX_DROPSEQ1_LSB, 32, 32'h0000_0020, "DROPSEQ1 just under half a range");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  // Flows share the four banks, el_tcp writes and reads meet drop records on
  // the same flow, and a quarter of the records carry another epoch.
  bit traffic_done;

  task automatic tcp_traffic();
    while (!traffic_done) begin
      int flow = $urandom_range(0, FLOWS - 1);
      logic [63:0] mask = {$urandom, $urandom} & TCP_BYTES;
      logic [EL_CTX_W-1:0] data = random_ctx();
      mask[EPOCH_BYTE] = ($urandom_range(0, 9) == 0);
      if (!mask[EPOCH_BYTE]) mask[ACT_BYTE] = 1'b0;
      data[EL_CTX_EPOCH_LSB+:8] = model_ctx[flow][EL_CTX_EPOCH_LSB+:8] + 8'd1;
      data[EL_CTX_ACT_LSB+:8] = ($urandom_range(0, 3) == 0) ? 8'($urandom_range(0, 7)) : 8'd0;
      tcp_write(flow, mask, data);
      repeat ($urandom_range(0, 12)) @(negedge clk);
    end
  endtask

  task automatic read_traffic();
    while (!traffic_done) begin
      read($urandom_range(0, FLOWS - 1));
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
  endtask

  // Deliveries of both queues wait while el_tcp's ready is mostly low, so
  // writes meet them in the queues. A command is pushed only with room for
  // it and the one before it.
  task automatic delivery_traffic();
    int serial = 0;
    while (!traffic_done) begin
      @(negedge clk);
      cmd_valid     = 1'b0;
      rsm_cmd_valid = 1'b0;
      dlv_ready     = ($urandom_range(0, 3) == 0);
      rsm_dlv_ready = ($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 2) == 0) begin
        cmd_data = '0;
        cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] = EL_FCC_DELIVER;
        cmd_data[EL_FCQ_FLOW_LSB+:EL_FLOW_W] = EL_FLOW_W'($urandom_range(0, FLOWS - 1));
        cmd_data[EL_FCQ_STATUS_LSB+:EL_LKS_W] = EL_LKS_HIT;
        cmd_data[EL_FCQ_PKT_LSB+:32] = 32'(serial);
        serial++;
        if ($urandom_range(0, 1) == 0) begin
          if (int'(cmd_count) < EL_FC_CMDQ - 2) cmd_valid = 1'b1;
        end else begin
          if (int'(rsm_count) < EL_RSM_FC_QUEUE - 2) rsm_cmd_valid = 1'b1;
        end
      end
      @(negedge clk);
      cmd_valid     = 1'b0;
      rsm_cmd_valid = 1'b0;
    end
    dlv_ready     = 1'b1;
    rsm_dlv_ready = 1'b1;
  endtask

  task automatic act_traffic();
    for (int n = 0; n < OPERATIONS; n++) begin
      int flow = $urandom_range(0, FLOWS - 1);
      logic [7:0] epoch = model_ctx[flow][EL_CTX_EPOCH_LSB+:8];
      if ($urandom_range(0, 3) == 0) epoch = epoch - 8'd1;
      verdict(flow, $urandom_range(0, 1), ($urandom_range(0, 4) == 0), $urandom, epoch);
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
    settle();
    traffic_done = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n      = 1'b0;
    tcp_valid  = 1'b0;
    read_valid = 1'b0;
    cmd_valid  = 1'b0;
    rsm_cmd_valid = 1'b0;
    cmd_data   = '0;
    dlv_ready  = 1'b1;
    rsm_dlv_ready = 1'b1;
    dfa_valid  = 1'b0;
    disp_valid = 1'b0;
    ald_valid  = 1'b0;
    ald_data   = '0;
    read_pending = 1'b0;
    late_tcp_valid = 1'b0;
    late_record_valid = 1'b0;
    packet_id  = 0;
    frames_blocked = 0;
    foreach (block_valid[f]) block_valid[f] = 1'b0;
    cycle      = 0;
    marks_earlier = 0;
    tcp_marks_earlier = 0;
    errors     = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // rule 1 drops and rule 2 blocks
    ald_data[RULE_DROP*4+:4]  = EL_ACTION_DROP;
    ald_data[RULE_BLOCK*4+:4] = EL_ACTION_BLOCK;
    ald_valid = 1'b1;
    do @(negedge clk); while (!ald_taken);
    ald_valid = 1'b0;

    // whole contexts first, since the banks start with random contents
    for (int flow = 0; flow < FLOWS; flow++) begin
      logic [EL_CTX_W-1:0] data;
      data = random_ctx();
      data[EL_CTX_ACT_LSB+:8] = 8'd0;
      tcp_write(flow, {EL_CTX_MASK_W{1'b1}}, data);
    end
    directed();

    fork
      tcp_traffic();
      read_traffic();
      act_traffic();
      delivery_traffic();
    join
    for (int flow = 0; flow < FLOWS; flow++) read(flow);
    repeat (4) @(negedge clk);

    $display("tb_el_act_ctx: %0d reads and %0d deliveries checked, %0d records applied, %0d stale, %0d marks kept, %0d earlier, %0d el_tcp marks kept, %0d earlier, %0d new epochs",
             reads_checked, deliveries_checked, records_applied, records_stale, marks_kept,
             marks_earlier, tcp_marks_kept, tcp_marks_earlier, epoch_clears);
    $display("tb_el_act_ctx: %0d frames dropped behind a block", frames_blocked);
    if (records_stale == 0 || marks_kept == 0 || marks_earlier == 0 || tcp_marks_kept == 0 ||
        tcp_marks_earlier == 0 || reads_checked < 1000 || deliveries_checked < 1000)
      fail("random traffic missed a case");
    if (errors == 0) $display("PASS tb_el_act_ctx");
    else $fatal(1, "tb_el_act_ctx: %0d errors", errors);
    $finish;
  end

endmodule
