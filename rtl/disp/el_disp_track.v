// ============================================================================
// el_disp_track.v : job completion, stream residency and state write-back
// ============================================================================

`include "el_defs.vh"
`include "el_disp_defs.vh"

module el_disp_track (
    input wire clk,
    input wire rst_n,

    // packet slots
    output wire                     slot_valid,
    input  wire                     slot_take,
    output wire [ EL_JOB_TAG_W-1:0] slot_id,
    input  wire                     slot_open,
    input  wire [  DISP_INFO_W-1:0] slot_info,
    input  wire [              2:0] slot_jobs,
    input  wire                     slot_last,
    input  wire [ EL_JOB_TAG_W-1:0] slot_add_id,
    input  wire                     slot_add,
    input  wire [     EL_GEN_W-1:0] slot_gen,
    input  wire [2*DISP_IMAGE_W-1:0] gen_image,
    input  wire                     slot_engine_we,
    input  wire [  EL_ENGINE_W-1:0] slot_engine,
    input  wire [     EL_LEN_W-1:0] slot_len,
    // newest packet slot of the flow when this packet's range was bound
    input  wire [ EL_JOB_TAG_W-1:0] slot_pred,

    // engine reports
    input  wire                end_valid,
    output wire                end_ready,
    input  wire [EL_END_W-1:0] end_rec,

    // holds released per flow, and job ends per engine
    output wire                         drop_valid,
    output wire [        EL_FLOW_W-1:0] drop_flow,
    output wire                         drop_leave,
    output wire [DISP_BIND_EPOCH_W-1:0] drop_epoch,
    output wire                         job_done,
    output wire [      EL_ENGINE_W-1:0] job_done_engine,
    output wire [         EL_LEN_W-1:0] job_done_len,

    // leave records as they are taken from the engines
    output wire                    leave_valid,
    output wire [   EL_FLOW_W-1:0] leave_flow,
    output wire                    leave_dir,
    output wire [EL_DFA_IDX_W-1:0] leave_dfa,
    output wire [  EL_STATE_W-1:0] leave_state,
    output wire [    EL_GEN_W-1:0] leave_gen,
    output wire [  EL_EPOCH_W-1:0] leave_epoch,
    // the leave at the binding table is older than its flow's newest range
    input  wire                    leave_stale,
    // a taken leave has not reached the context port yet
    output wire                    write_wait,

    // state write-back
    output wire                     ctx_valid,
    input  wire                     ctx_ready,
    output wire [    EL_FLOW_W-1:0] ctx_flow,
    output wire [EL_CTX_MASK_W-1:0] ctx_mask,
    output wire [     EL_CTX_W-1:0] ctx_data,

    // pins
    output wire                 op_valid,
    input  wire                 op_ready,
    output wire [EL_FCOP_W-1:0] op,
    output wire [EL_FLOW_W-1:0] op_flow,

    // finished packets
    output wire                 done_valid,
    input  wire                 done_ready,
    output wire [EL_DONE_W-1:0] done,

    output wire [1:0] gen_busy,
    output wire       busy
);

  // ==========================================================================
  // Packet slots
  // ==========================================================================
  // A slot holds one packet from its first range to its done record. The
  // job count lives in flops so that a job end and new jobs can meet.
  reg  [ DISP_JOBS_W-1:0] trk_jobs       [0:DISP_SLOTS-1];
  reg  [  DISP_SLOTS-1:0] trk_last;
  reg  [  DISP_SLOTS-1:0] trk_used;
  reg  [  DISP_SLOTS-1:0] trk_ready_bits;

  wire                    trk_release;
  wire [EL_JOB_TAG_W-1:0] trk_release_id;

  // A released slot can be handed out again three cycles later. Its done
  // fields have been read by then, and el_act never sees the slot number.
  el_disp_free u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .used      (trk_used),
      .slot_valid(slot_valid),
      .slot_take (slot_take),
      .slot_id   (slot_id)
  );

  // packet information, written at the first range, read at the done
  wire [DISP_INFO_W-1:0] trk_info_rdata;
  wire                   trk_info_re;

  el_ram_1r1w #(
      .WIDTH(DISP_INFO_W),
      .DEPTH(DISP_SLOTS)
  ) u_slot_info (
      .clk  (clk),
      .re   (trk_info_re),
      .raddr(trk_release_id),
      .rdata(trk_info_rdata),
      .we   (slot_open),
      .waddr(slot_add_id),
      .wdata(slot_info)
  );

  // ==========================================================================
  // Engine reports
  // ==========================================================================
  // Reports wait in a two-entry queue, so the residency match starts from
  // flops. A leave counts as taken when it enters the queue: its stream has
  // left the engine, and the job builder patches its jobs in that cycle.
  wire                    rpt_in_kind = end_rec[EL_END_KIND_LSB];
  wire [EL_JOB_TAG_W-1:0] rpt_in_tag = end_rec[EL_END_TAG_LSB+:EL_JOB_TAG_W];

  // A job end names its engine through its packet slot, a leave in its tag
  reg  [ EL_ENGINE_W-1:0] trk_slot_engine                                    [0:DISP_SLOTS-1];

  always @(posedge clk) begin
    if (slot_engine_we) trk_slot_engine[slot_add_id] <= slot_engine;
  end

  // length of each packet's first range, subtracted from the engine load
  // at each job end
  wire [EL_LEN_W-1:0] trk_len_rdata;
  reg [EL_JOB_TAG_W-1:0] trk_len_tag_s1;
  wire [EL_JOB_TAG_W-1:0] trk_head_tag;

  el_ram_1r1w #(
      .WIDTH(EL_LEN_W),
      .DEPTH(DISP_SLOTS)
  ) u_slot_len (
      .clk  (clk),
      .re   (1'b1),
      .raddr(trk_head_tag),
      .rdata(trk_len_rdata),
      .we   (slot_open),
      .waddr(slot_add_id),
      .wdata(slot_len)
  );

  always @(posedge clk) begin
    trk_len_tag_s1 <= trk_head_tag;
  end

  wire [EL_ENGINE_W-1:0] rpt_in_engine = (rpt_in_kind == EL_END_KIND_LEAVE[0]) ?
      rpt_in_tag[EL_ENGINE_W-1:0] : trk_slot_engine[rpt_in_tag];

  wire rpt_in_ready;
  wire rpt_valid;
  wire rpt_pop;
  wire [EL_ENGINE_W+EL_END_W-1:0] rpt_head;
  wire [1:0] rpt_count;

  el_fifo #(
      .WIDTH(EL_ENGINE_W + EL_END_W),
      .DEPTH(2)
  ) u_reports (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid),
      .in_ready (rpt_in_ready),
      .in_data  ({rpt_in_engine, end_rec}),
      .out_valid(rpt_valid),
      .out_ready(rpt_pop),
      .out_data (rpt_head),
      .count    (rpt_count)
  );

  assign end_ready = rpt_in_ready;

  wire rpt_leave_in = end_valid && rpt_in_ready && (rpt_in_kind == EL_END_KIND_LEAVE[0]);

  wire [EL_END_W-1:0] rpt_rec = rpt_head[EL_END_W-1:0];
  wire [EL_ENGINE_W-1:0] trk_end_engine = rpt_head[EL_END_W+:EL_ENGINE_W];

  wire trk_end_kind = rpt_rec[EL_END_KIND_LSB];
  wire [EL_FLOW_W-1:0] trk_end_flow = rpt_rec[EL_END_FLOW_LSB+:EL_FLOW_W];
  wire trk_end_dir = rpt_rec[EL_END_DIR_LSB];
  wire [EL_DFA_IDX_W-1:0] trk_end_dfa = rpt_rec[EL_END_DFA_LSB+:EL_DFA_IDX_W];
  wire [EL_GEN_W-1:0] trk_end_gen = rpt_rec[EL_END_GEN_LSB+:EL_GEN_W];
  wire [EL_EPOCH_W-1:0] trk_end_epoch = rpt_rec[EL_END_EPOCH_LSB+:EL_EPOCH_W];
  wire [EL_STATE_W-1:0] trk_end_state = rpt_rec[EL_END_STATE_LSB+:EL_STATE_W];
  wire [EL_JOB_TAG_W-1:0] trk_end_tag = rpt_rec[EL_END_TAG_LSB+:EL_JOB_TAG_W];
  assign trk_head_tag = trk_end_tag;
  wire trk_len_ok = (trk_len_tag_s1 == trk_end_tag);

  // ==========================================================================
  // Residency mirror
  // ==========================================================================
  // The mirror follows each engine's stream-state table: a job end adds its
  // stream, a leave removes it. The flow stays pinned while any of its
  // streams is resident, so its handle is never reused under a saved state.
  // Keys sit in one register-file row per engine, valid and generation bits
  // in flops. The row of the record at the head is read every cycle, and the
  // record is taken only when the row read in the previous cycle is its own
  // and was not written then. A change of engine between records, or an add
  // on the same engine, costs one cycle.
  reg [DISP_MIRROR-1:0] trk_mirror_valid[0:EL_ENGINES-1];
  reg [DISP_MIRROR-1:0] trk_mirror_gen[0:EL_ENGINES-1];
  wire [DISP_STREAM_W-1:0] trk_end_key = {trk_end_flow, trk_end_dir, trk_end_dfa};
  wire [DISP_MIRROR_ROW_W-1:0] trk_row;
  reg [DISP_MIRROR_ROW_W-1:0] trk_row_new;
  reg [EL_ENGINE_W-1:0] trk_row_engine_s1;
  reg trk_row_written_s1;
  reg [DISP_MIRROR-1:0] trk_hit;
  reg [DISP_MIRROR-1:0] trk_free_way;
  wire trk_row_write;
  integer mi;

  el_ram_1r1w #(
      .WIDTH(DISP_MIRROR_ROW_W),
      .DEPTH(EL_ENGINES)
  ) u_mirror (
      .clk  (clk),
      .re   (1'b1),
      .raddr(trk_end_engine),
      .rdata(trk_row),
      .we   (trk_row_write),
      .waddr(trk_end_engine),
      .wdata(trk_row_new)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_row_written_s1 <= 1'b0;
    end else begin
      trk_row_written_s1 <= trk_row_write;
    end
  end

  always @(posedge clk) begin
    trk_row_engine_s1 <= trk_end_engine;
  end

  // a write goes to the row read in the same cycle
  wire trk_row_ok = (trk_row_engine_s1 == trk_end_engine) && !trk_row_written_s1;

  always @(*) begin
    trk_row_new = trk_row;
    for (mi = 0; mi < DISP_MIRROR; mi = mi + 1) begin
      trk_hit[mi] = trk_mirror_valid[trk_end_engine][mi] &&
                    (trk_row[mi*DISP_STREAM_W+:DISP_STREAM_W] == trk_end_key);
    end
    trk_free_way = ~trk_mirror_valid[trk_end_engine] & (trk_mirror_valid[trk_end_engine] + 1'b1);
    for (mi = 0; mi < DISP_MIRROR; mi = mi + 1) begin
      if (trk_free_way[mi]) trk_row_new[mi*DISP_STREAM_W+:DISP_STREAM_W] = trk_end_key;
    end
  end

  wire trk_resident = |trk_hit;
  // generation the stream was counted under
  wire trk_hit_gen = |(trk_hit & trk_mirror_gen[trk_end_engine]);
  wire trk_mirror_full = (trk_free_way == {DISP_MIRROR{1'b0}});

  // ==========================================================================
  // Report handling
  // ==========================================================================
  // A job end of a stream not yet resident asks for a pin; a leave writes
  // the state back and unpins once the write is taken.
  wire trk_op_ready;
  wire trk_wb_ready;
  wire trk_is_job = rpt_valid && trk_row_ok && trk_len_ok && (trk_end_kind == EL_END_KIND_JOB[0]);
  wire trk_is_leave = rpt_valid && trk_row_ok && (trk_end_kind == EL_END_KIND_LEAVE[0]);
  wire trk_need_pin = trk_is_job && !trk_resident;

  assign rpt_pop = trk_is_job ? (!trk_need_pin || (trk_op_ready && !trk_mirror_full)) :
                   trk_is_leave ? trk_wb_ready : 1'b0;

  wire trk_end_fire = rpt_valid && rpt_pop;
  wire trk_job_fire = trk_end_fire && trk_is_job;
  wire trk_leave_fire = trk_end_fire && trk_is_leave;
  assign trk_row_write = trk_job_fire && !trk_resident;

  genvar ge;
  generate
    for (ge = 0; ge < EL_ENGINES; ge = ge + 1) begin : g_mirror
      integer wi;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trk_mirror_valid[ge] <= {DISP_MIRROR{1'b0}};
        end else if (trk_end_fire && trk_end_engine == ge) begin
          if (trk_is_job && !trk_resident)
            trk_mirror_valid[ge] <= trk_mirror_valid[ge] | trk_free_way;
          if (trk_is_leave) trk_mirror_valid[ge] <= trk_mirror_valid[ge] & ~trk_hit;
        end
      end

      always @(posedge clk) begin
        if (trk_job_fire && trk_end_engine == ge) begin
          for (wi = 0; wi < DISP_MIRROR; wi = wi + 1) begin
            if (!trk_resident && trk_free_way[wi]) trk_mirror_gen[ge][wi] <= trk_end_gen[0];
            if (trk_hit[wi]) trk_mirror_gen[ge][wi] <= trk_end_gen[0];
          end
        end
      end
    end
  endgenerate

  // A job end of a resident stream and a leave each end one hold of the
  // flow; a job end that makes its stream resident turns its hold over.
  assign drop_valid      = (trk_job_fire && trk_resident) || trk_leave_fire;
  assign drop_flow       = trk_end_flow;
  assign drop_leave      = trk_leave_fire;
  assign drop_epoch      = trk_end_epoch[DISP_BIND_EPOCH_W-1:0];
  assign job_done        = trk_job_fire;
  assign job_done_engine = trk_end_engine;
  assign job_done_len    = trk_len_rdata;

  assign leave_valid     = rpt_leave_in;
  assign leave_flow      = end_rec[EL_END_FLOW_LSB+:EL_FLOW_W];
  assign leave_dir       = end_rec[EL_END_DIR_LSB];
  assign leave_dfa       = end_rec[EL_END_DFA_LSB+:EL_DFA_IDX_W];
  assign leave_state     = end_rec[EL_END_STATE_LSB+:EL_STATE_W];
  assign leave_gen       = end_rec[EL_END_GEN_LSB+:EL_GEN_W];
  assign leave_epoch     = end_rec[EL_END_EPOCH_LSB+:EL_EPOCH_W];

  // leaves taken and not yet past the residency match
  reg [1:0] rpt_leaves;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rpt_leaves <= 2'd0;
    else rpt_leaves <= rpt_leaves + {1'b0, rpt_leave_in} - {1'b0, trk_leave_fire};
  end

  // ==========================================================================
  // State write-back and pin requests
  // ==========================================================================
  // Writes leave in queue order, and each unpin follows its write through
  // the unpin queue, so that a flow is unpinned only after its last state
  // write was taken by the cache. A leave waits one
  // cycle in front of the queue for the binding table's answer: a stale
  // leave only unpins, because a newer connection of its flow has ranges
  // dispatched and its state would hide theirs.
  wire trk_wb_valid;
  wire [DISP_WB_W:0] trk_wb;
  wire trk_wb_pop;
  wire [2:0] trk_wb_count;
  wire trk_wb_in_ready;

  // The image number is taken when the leave is taken: a leave of a
  // draining slot belongs to the image being replaced.
  wire [DISP_IMAGE_W-1:0] trk_end_image = gen_image[trk_end_gen*DISP_IMAGE_W+:DISP_IMAGE_W];

  reg wb_s1_valid;
  reg wb_s1_new;
  reg wb_s1_skip;
  reg [DISP_WB_W-1:0] wb_s1;

  wire wb_s1_stale = wb_s1_new ? leave_stale : wb_s1_skip;
  wire wb_s1_push = wb_s1_valid && trk_wb_in_ready;

  assign trk_wb_ready = !wb_s1_valid || trk_wb_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_s1_valid <= 1'b0;
      wb_s1_new   <= 1'b0;
    end else begin
      if (trk_leave_fire) wb_s1_valid <= 1'b1;
      else if (wb_s1_push) wb_s1_valid <= 1'b0;
      wb_s1_new <= trk_leave_fire;
    end
  end

  always @(posedge clk) begin
    if (trk_leave_fire) begin
      wb_s1 <= {
        trk_end_flow,
        trk_end_dir,
        trk_end_dfa,
        trk_end_gen,
        trk_end_image,
        trk_end_state[DISP_ADDR_W-1:0]
      };
    end
    if (wb_s1_new) wb_s1_skip <= leave_stale;
  end

  el_fifo #(
      .WIDTH(DISP_WB_W + 1),
      .DEPTH(4)
  ) u_writebacks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_s1_valid),
      .in_ready (trk_wb_in_ready),
      .in_data  ({wb_s1_stale, wb_s1}),
      .out_valid(trk_wb_valid),
      .out_ready(trk_wb_pop),
      .out_data (trk_wb),
      .count    (trk_wb_count)
  );

  wire wb_stale = trk_wb[DISP_WB_W];
  wire [EL_FLOW_W-1:0] wb_flow = trk_wb[DISP_WB_FLOW_LSB+:EL_FLOW_W];
  wire wb_dir = trk_wb[DISP_WB_DIR_LSB];
  wire [EL_DFA_IDX_W-1:0] wb_dfa = trk_wb[DISP_WB_DFA_LSB+:EL_DFA_IDX_W];
  wire [EL_GEN_W-1:0] wb_gen = trk_wb[DISP_WB_GEN_LSB+:EL_GEN_W];
  wire [DISP_IMAGE_W-1:0] wb_image = trk_wb[DISP_WB_IMAGE_LSB+:DISP_IMAGE_W];
  wire [EL_STATE_W-1:0] wb_state = {
    {(EL_STATE_W - DISP_ADDR_W) {1'b0}}, trk_wb[DISP_WB_STATE_LSB+:DISP_ADDR_W]
  };

  // state bytes of the stream and the direction's tag byte
  wire [5:0] wb_state_byte = (wb_dir ? EL_CTX_STATES1_LSB[8:3] : EL_CTX_STATES0_LSB[8:3]) +
                             {3'd0, wb_dfa, 1'b0};
  wire [5:0] wb_tag_byte = wb_dir ? EL_CTX_STAG1_LSB[8:3] : EL_CTX_STAG0_LSB[8:3];
  wire [7:0] wb_tag = {wb_image, wb_gen, 1'b1};

  // A write enters the port only while its unpin has room behind it
  wire unp_in_ready;

  assign ctx_valid = trk_wb_valid && !wb_stale && unp_in_ready;
  assign ctx_flow = wb_flow;
  assign ctx_mask  = ({{(EL_CTX_MASK_W - 2) {1'b0}}, 2'b11} << wb_state_byte) |
                     ({{(EL_CTX_MASK_W - 1) {1'b0}}, 1'b1} << wb_tag_byte);
  assign ctx_data  = ({{(EL_CTX_W - EL_STATE_W) {1'b0}}, wb_state} << {wb_state_byte, 3'd0}) |
                     ({{(EL_CTX_W - 8) {1'b0}}, wb_tag} << {wb_tag_byte, 3'd0});

  wire trk_ctx_fire = ctx_valid && ctx_ready;
  assign trk_wb_pop = trk_wb_valid && (wb_stale ? unp_in_ready : trk_ctx_fire);

  // A context read waits for every taken leave's write, so it returns the
  // leave's state.
  assign write_wait = (rpt_leaves != 2'd0) || wb_s1_valid || (trk_wb_count != 3'd0);

  // ==========================================================================
  // Unpins
  // ==========================================================================
  // The unpin of a leave enters this queue in the cycle its write is taken,
  // or at once for a stale leave, so the pin port never waits on the
  // context port's ready, and the unpin still follows the write it guards.
  wire                 unp_valid;
  wire                 unp_pop;
  wire [EL_FLOW_W-1:0] unp_flow;
  wire [          1:0] unp_count;

  el_fifo #(
      .WIDTH(EL_FLOW_W),
      .DEPTH(2)
  ) u_unpins (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_wb_pop),
      .in_ready (unp_in_ready),
      .in_data  (wb_flow),
      .out_valid(unp_valid),
      .out_ready(unp_pop),
      .out_data (unp_flow),
      .count    (unp_count)
  );

  // ==========================================================================
  // Pin port
  // ==========================================================================
  // Pin requests from job ends and unpins share one queue in front of the
  // port, so the port's outputs come from flops. Unpins go first so the
  // queue of leaves drains.
  wire                 pin_in_ready;
  wire                 pin_in_valid = unp_valid || (trk_need_pin && !trk_mirror_full);
  wire                 pin_in_unpin = unp_valid;
  wire [EL_FLOW_W-1:0] pin_in_flow = unp_valid ? unp_flow : trk_end_flow;
  wire                 pin_out_unpin;
  wire [EL_FLOW_W-1:0] pin_out_flow;
  wire [          1:0] pin_count;
  wire                 pin_pop = op_valid && op_ready;

  el_fifo #(
      .WIDTH(EL_FLOW_W + 1),
      .DEPTH(2)
  ) u_pin_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pin_in_valid),
      .in_ready (pin_in_ready),
      .in_data  ({pin_in_unpin, pin_in_flow}),
      .out_valid(op_valid),
      .out_ready(op_ready),
      .out_data ({pin_out_unpin, pin_out_flow}),
      .count    (pin_count)
  );

  assign op           = pin_out_unpin ? EL_FCOP_UNPIN : EL_FCOP_PIN;
  assign op_flow      = pin_out_flow;
  assign unp_pop      = unp_valid && pin_in_ready;
  assign trk_op_ready = pin_in_ready && !unp_valid;


  // ==========================================================================
  // Job counts and packet order
  // ==========================================================================
  // A packet waits for its flow's previous packet while that one holds its
  // slot. A slot that waits for none names itself, and every release
  // clears the waits on the released slot. A slot still held when the
  // packet is taken is older, so the waits cannot form a loop.
  // The slot named as the flow's newest may have passed to another flow
  // since, whose packet can wait behind a long engine list. Each slot keeps
  // the low bits of its flow handle, and a packet waits only on a slot whose
  // bits match its own; a false match only adds a wait on an older packet.
  wire trk_dec = trk_job_fire;
  wire [DISP_OWNER_W-1:0] trk_take_owner = slot_info[EL_DONE_FLOW_LSB+:DISP_OWNER_W];
  reg [DISP_OWNER_W-1:0] trk_owner[0:DISP_SLOTS-1];
  wire trk_link = trk_used[slot_pred] && (trk_owner[slot_pred] == trk_take_owner) &&
                  !(trk_release && (trk_release_id == slot_pred));
  reg [EL_JOB_TAG_W-1:0] trk_pred[0:DISP_SLOTS-1];
  integer si;

  genvar gs;
  generate
    for (gs = 0; gs < DISP_SLOTS; gs = gs + 1) begin : g_slot
      localparam [EL_JOB_TAG_W-1:0] SLOT_ID = gs;
      wire trk_add_here = slot_add && (slot_add_id == SLOT_ID);
      wire trk_dec_here = trk_dec && (trk_end_tag == SLOT_ID);
      wire trk_rel_here = trk_release && (trk_release_id == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trk_jobs[gs] <= {DISP_JOBS_W{1'b0}};
          trk_used[gs] <= 1'b0;
          trk_last[gs] <= 1'b0;
          trk_pred[gs] <= SLOT_ID;
        end else begin
          if (slot_take && (slot_add_id == SLOT_ID)) begin
            trk_pred[gs] <= trk_link ? slot_pred : SLOT_ID;
          end else if (trk_release && (trk_pred[gs] == trk_release_id)) begin
            trk_pred[gs] <= SLOT_ID;
          end
          trk_jobs[gs] <= trk_jobs[gs] +
                          (trk_add_here ? {{(DISP_JOBS_W - 3) {1'b0}}, slot_jobs} : {DISP_JOBS_W{1'b0}}) -
                          (trk_dec_here ? {{(DISP_JOBS_W - 1) {1'b0}}, 1'b1} : {DISP_JOBS_W{1'b0}});
          if (trk_rel_here) begin
            trk_used[gs] <= 1'b0;
            trk_last[gs] <= 1'b0;
          end else if (trk_add_here) begin
            trk_used[gs] <= 1'b1;
            if (slot_last) trk_last[gs] <= 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) trk_owner[gs] <= {DISP_OWNER_W{1'b0}};
        else if (slot_take && (slot_add_id == SLOT_ID)) trk_owner[gs] <= trk_take_owner;
      end

      always @(*) begin
        trk_ready_bits[gs] = trk_used[gs] && trk_last[gs] && (trk_jobs[gs] == {DISP_JOBS_W{1'b0}}) &&
                             (trk_pred[gs] == SLOT_ID);
      end
    end
  endgenerate

  // ==========================================================================
  // Finished packets
  // ==========================================================================
  // A slot is finished when its last range is in, no job is left and its
  // flow's previous packet has been released. One finished slot is picked
  // per cycle by a rotating scan of ready bits.
  wire [ DISP_SLOTS-1:0] trk_pick;
  reg                    trk_out_valid;
  reg                    trk_read_s1;
  reg  [DISP_INFO_W-1:0] trk_out_info;

  el_rr_arb #(
      .N(DISP_SLOTS)
  ) u_finish_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (trk_ready_bits),
      .grant (trk_pick),
      .accept(trk_release)
  );

  reg [EL_JOB_TAG_W-1:0] trk_pick_id;
  always @(*) begin
    trk_pick_id = {EL_JOB_TAG_W{1'b0}};
    for (si = 0; si < DISP_SLOTS; si = si + 1) begin
      if (trk_pick[si]) trk_pick_id = trk_pick_id | si[EL_JOB_TAG_W-1:0];
    end
  end

  // A done record waits until the pin port has passed the operations queued
  // when its slot was released. The pin of a stream that one of the
  // packet's job ends made resident must reach el_fcache before the done
  // record can lead to the release of the packet's own pin.
  reg  [1:0] trk_out_pins;
  wire       trk_out_fire = trk_out_valid && (trk_out_pins == 2'd0) && done_ready;

  // release takes the slot, reads its information, and frees it
  assign trk_release    = (|trk_ready_bits) && !trk_read_s1 && (!trk_out_valid || trk_out_fire);
  assign trk_release_id = trk_pick_id;
  assign trk_info_re = trk_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_read_s1   <= 1'b0;
      trk_out_valid <= 1'b0;
      trk_out_pins  <= 2'd0;
    end else begin
      trk_read_s1 <= trk_release;
      if (trk_read_s1) trk_out_valid <= 1'b1;
      else if (trk_out_fire) trk_out_valid <= 1'b0;
      if (trk_release) trk_out_pins <= pin_count - {1'b0, pin_pop};
      else if (pin_pop && (trk_out_pins != 2'd0)) trk_out_pins <= trk_out_pins - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (trk_read_s1) trk_out_info <= trk_info_rdata;
  end

  assign done_valid = trk_out_valid && (trk_out_pins == 2'd0);
  assign done       = trk_out_info[EL_DONE_W-1:0];

  // ==========================================================================
  // Generation use and idle
  // ==========================================================================
  // A slot is busy while it has jobs in flight or streams resident in an
  // engine, so a replace load starts only after every state of the old image
  // has been written back under the old image number.
  reg [DISP_GEN_JOBS_W-1:0] trk_gen_jobs[0:1];
  reg [DISP_RESIDENT_W-1:0] trk_gen_resident[0:1];
  wire trk_add_stream = trk_job_fire && !trk_resident;
  wire trk_move_stream = trk_job_fire && trk_resident && (trk_hit_gen != trk_end_gen[0]);

  genvar gg;
  generate
    for (gg = 0; gg < 2; gg = gg + 1) begin : g_gen
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trk_gen_jobs[gg] <= {DISP_GEN_JOBS_W{1'b0}};
        end else begin
          trk_gen_jobs[gg] <= trk_gen_jobs[gg] +
              ((slot_add && slot_gen == gg) ? {{(DISP_GEN_JOBS_W - 3) {1'b0}}, slot_jobs} :
                                              {DISP_GEN_JOBS_W{1'b0}}) -
              ((trk_dec && trk_end_gen == gg) ? {{(DISP_GEN_JOBS_W - 1) {1'b0}}, 1'b1} :
                                                {DISP_GEN_JOBS_W{1'b0}});
        end
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trk_gen_resident[gg] <= {DISP_RESIDENT_W{1'b0}};
        end else begin
          trk_gen_resident[gg] <= trk_gen_resident[gg] +
              (((trk_add_stream || trk_move_stream) && (trk_end_gen == gg)) ?
               {{(DISP_RESIDENT_W - 1) {1'b0}}, 1'b1} : {DISP_RESIDENT_W{1'b0}}) -
              (((trk_leave_fire || trk_move_stream) && (trk_hit_gen == gg)) ?
               {{(DISP_RESIDENT_W - 1) {1'b0}}, 1'b1} : {DISP_RESIDENT_W{1'b0}});
        end
      end

      assign gen_busy[gg] = (trk_gen_jobs[gg] != {DISP_GEN_JOBS_W{1'b0}}) || (trk_gen_resident[gg] != {DISP_RESIDENT_W{1'b0}});
    end
  endgenerate

  assign busy = (|trk_used) || rpt_valid || wb_s1_valid || trk_wb_valid || unp_valid ||
                op_valid || trk_out_valid || trk_read_s1;

  // counts kept for their full width only
  /* verilator lint_off UNUSEDSIGNAL */
  wire trk_unused = ^{rpt_count, unp_count, end_rec, trk_end_state, trk_end_epoch};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
