// ============================================================================
// el_rsm_chk.sv : reassembly store port, ordering and hazard checker
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"
// Only the record aux bits shared with el_tcp are used
/* verilator lint_off UNUSEDPARAM */
`include "el_tcp_defs.vh"
/* verilator lint_on UNUSEDPARAM */

module el_rsm_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tcp_valid,
    input logic                     tcp_ready,
    input logic [    EL_RSOP_W-1:0] tcp_op,
    input logic [     EL_PKT_W-1:0] tcp_pkt,
    input logic [    EL_FLOW_W-1:0] tcp_flow,
    input logic [    EL_SLOT_W-1:0] tcp_slot,
    input logic [             31:0] tcp_seq,
    input logic                     fc_valid,
    input logic                     fc_ready,
    input logic [     EL_PKT_W-1:0] fc_pkt,
    input logic [    EL_FLOW_W-1:0] fc_flow,
    input logic                     fc_op_valid,
    input logic                     fc_op_ready,
    input logic [    EL_FCOP_W-1:0] fc_op,
    input logic [    EL_FLOW_W-1:0] fc_op_flow,
    input logic                     pbuf_rd_valid,
    input logic                     pbuf_rd_ready,
    input logic [    EL_CELL_W-1:0] pbuf_rd_cell,
    input logic                     pbuf_rd_word,
    input logic [ EL_PRD_TAG_W-1:0] pbuf_rd_tag,
    input logic                     pbuf_wr_valid,
    input logic                     pbuf_wr_ready,
    input logic [    EL_WORD_W-1:0] pbuf_wr_data,
    input logic [   EL_BYTES_W-1:0] pbuf_wr_bytes,
    input logic                     pbuf_wr_last,
    input logic [    EL_PORT_W-1:0] pbuf_wr_port,
    input logic                     pbuf_vd_valid,
    input logic                     pbuf_vd_ready,
    input logic [  EL_PKT_ID_W-1:0] pbuf_vd_pkt,
    input logic                     pbuf_vd_kept,
    input logic                     axi_awvalid,
    input logic                     axi_awready,
    input logic [ EL_AXI_TAG_W-1:0] axi_awtag,
    input logic [EL_AXI_ADDR_W-1:0] axi_awaddr,
    input logic [ EL_AXI_LEN_W-1:0] axi_awlen,
    input logic                     axi_wvalid,
    input logic                     axi_wready,
    input logic [EL_AXI_DATA_W-1:0] axi_wdata,
    input logic                     axi_wlast,
    input logic                     axi_bvalid,
    input logic                     axi_bready,
    input logic                     axi_arvalid,
    input logic                     axi_arready,
    input logic [ EL_AXI_TAG_W-1:0] axi_artag,
    input logic [EL_AXI_ADDR_W-1:0] axi_araddr,
    input logic [ EL_AXI_LEN_W-1:0] axi_arlen,
    input logic                     axi_rvalid,
    input logic                     axi_rready,
    input logic                     evq_valid,
    input logic                     init_start,
    input logic                     init_done,
    input logic [              2:0] cnt_inc,
    input logic                     idle,
    input logic                     pbuf_id_valid,
    input logic                     id_owed,
    input logic                     put_valid,
    input logic                     put_ready,
    input logic [EL_RSM_MARKS-1:0]  mark_valid,
    input logic                     list_split,
    input logic [  EL_BLOCK_W-1:0]  cfg_blocks,
    input logic [EL_AXI_ADDR_W-1:0] cfg_block_base,
    input logic                     alloc_valid,
    input logic                     alloc_ready,
    input logic [EL_RSM_ENT_BLOCK_W-1:0] alloc_block,
    input logic [EL_RSM_ENT_BLOCK_W-1:0] put_block,
    input logic [EL_RSM_ENGINES-1:0] eng_idle,
    input logic [EL_RSM_ENGINES*EL_SLOT_W-1:0] eng_slots,
    input logic [EL_RSM_ENGINES-1:0] stale_add,
    input logic [EL_RSM_ENGINES-1:0] stale_remove,
    input logic [EL_RSM_STALE_SLOTS-1:0] stale_valid,
    input logic [EL_RSM_STALE_SLOTS*EL_SLOT_W-1:0] stale_slots
);

  localparam int MAX_BURST = 16;
  localparam longint PAGE = 4096;
  localparam longint BEAT = 32;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  el_hs_chk #(
      .WIDTH(EL_RSOP_W + EL_PKT_W + EL_FLOW_W + EL_SLOT_W + 32)
  ) u_tcp_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tcp_valid),
      .ready  (tcp_ready),
      .payload({tcp_op, tcp_pkt, tcp_flow, tcp_slot, tcp_seq})
  );

  el_hs_chk #(
      .WIDTH(EL_PKT_W + EL_FLOW_W)
  ) u_fc_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_valid),
      .ready  (fc_ready),
      .payload({fc_pkt, fc_flow})
  );

  el_hs_chk #(
      .WIDTH(EL_FCOP_W + EL_FLOW_W)
  ) u_fc_op_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_op_valid),
      .ready  (fc_op_ready),
      .payload({fc_op, fc_op_flow})
  );

  el_hs_chk #(
      .WIDTH(EL_CELL_W + 1 + EL_PRD_TAG_W)
  ) u_rd_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pbuf_rd_valid),
      .ready  (pbuf_rd_ready),
      .payload({pbuf_rd_cell, pbuf_rd_word, pbuf_rd_tag})
  );

  el_hs_chk #(
      .WIDTH(EL_WORD_W + EL_BYTES_W + 1 + EL_PORT_W)
  ) u_wr_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pbuf_wr_valid),
      .ready  (pbuf_wr_ready),
      .payload({pbuf_wr_data, pbuf_wr_bytes, pbuf_wr_last, pbuf_wr_port})
  );

  el_hs_chk #(
      .WIDTH(EL_PKT_ID_W + 1)
  ) u_vd_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pbuf_vd_valid),
      .ready  (pbuf_vd_ready),
      .payload({pbuf_vd_kept, pbuf_vd_pkt})
  );

  el_hs_chk #(
      .WIDTH(EL_AXI_TAG_W + EL_AXI_ADDR_W + EL_AXI_LEN_W)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axi_awvalid),
      .ready  (axi_awready),
      .payload({axi_awtag, axi_awaddr, axi_awlen})
  );

  el_hs_chk #(
      .WIDTH(EL_AXI_DATA_W + 1)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axi_wvalid),
      .ready  (axi_wready),
      .payload({axi_wdata, axi_wlast})
  );

  el_hs_chk #(
      .WIDTH(EL_AXI_TAG_W + EL_AXI_ADDR_W + EL_AXI_LEN_W)
  ) u_ar_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axi_arvalid),
      .ready  (axi_arready),
      .payload({axi_artag, axi_araddr, axi_arlen})
  );

  // ==========================================================================
  // Write tracking
  // ==========================================================================
  typedef struct {
    longint first;
    longint last;
  } range_t;

  range_t      writes_open [$];
  int unsigned w_expected  [$];
  int unsigned w_beat;
  bit          read_hazard;
  bit          initialized;
  bit          started;
  // pins of each flow: handed over by a HOLD as it is accepted, taken by
  // PIN and given back by UNPIN
  int          pins        [int];
  int          pins_total;

  always_comb begin
    read_hazard = 1'b0;
    foreach (writes_open[i]) begin
      if ((writes_open[i].first <= longint'(axi_araddr) + (longint'(axi_arlen) + 1) * BEAT - 1) &&
          (longint'(axi_araddr) <= writes_open[i].last)) begin
        read_hazard = 1'b1;
      end
    end
    if (axi_awvalid && axi_awready &&
        (longint'(axi_awaddr) <= longint'(axi_araddr) + (longint'(axi_arlen) + 1) * BEAT - 1) &&
        (longint'(axi_araddr) <= longint'(axi_awaddr) + (longint'(axi_awlen) + 1) * BEAT - 1)) begin
      read_hazard = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open.delete();
      w_expected.delete();
      w_beat      <= 0;
      initialized <= 1'b0;
      started     <= 1'b0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        writes_open.push_back('{longint'(axi_awaddr),
                              longint'(axi_awaddr) + (longint'(axi_awlen) + 1) * BEAT - 1});
        w_expected.push_back(int'(axi_awlen));
      end
      if (axi_wvalid && axi_wready) begin
        w_beat <= axi_wlast ? 0 : w_beat + 1;
        if (axi_wlast) begin
          void'(w_expected.pop_front());
        end
      end
      if (axi_bvalid && axi_bready && (writes_open.size() != 0)) begin
        void'(writes_open.pop_front());
      end
      if (init_done) begin
        initialized <= 1'b1;
      end
      if (init_start) begin
        started <= 1'b1;
      end
    end
  end

  // The map is updated in one process, in program order
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pins.delete();
      pins_total = 0;
    end else begin
      if (tcp_valid && tcp_ready && (tcp_op == EL_RSOP_HOLD)) begin
        pins[int'(tcp_flow)] = pins.exists(int'(tcp_flow)) ? pins[int'(tcp_flow)] + 1 : 1;
        pins_total++;
      end
      if (fc_op_valid && fc_op_ready) begin
        if (!pins.exists(int'(fc_op_flow))) pins[int'(fc_op_flow)] = 0;
        pins[int'(fc_op_flow)] += (fc_op == EL_FCOP_PIN) ? 1 : -1;
        pins_total += (fc_op == EL_FCOP_PIN) ? 1 : -1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // DRAM rules
  // ==========================================================================
  // No read of an address with an unacknowledged write of this unit
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> !read_hazard)
  else $error("el_rsm_chk: read overlaps a write without response");

  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> (int'(axi_awlen) < MAX_BURST) &&
                   (axi_awaddr[4:0] == 5'd0) &&
                   ((longint'(axi_awaddr) % PAGE) + (longint'(axi_awlen) + 1) * BEAT <= PAGE))
  else $error("el_rsm_chk: write burst too long, unaligned or across 4 KiB");

  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> (int'(axi_arlen) < MAX_BURST) &&
                   (axi_araddr[4:0] == 5'd0) &&
                   ((longint'(axi_araddr) % PAGE) + (longint'(axi_arlen) + 1) * BEAT <= PAGE))
  else $error("el_rsm_chk: read burst too long, unaligned or across 4 KiB");

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |->
                   (w_expected.size() != 0) && (axi_wlast == (w_beat == w_expected[0])))
  else $error("el_rsm_chk: write data without address or wrong last beat");

  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> (writes_open.size() != 0))
  else $error("el_rsm_chk: write response without write");

  assert property (@(posedge clk) disable iff (!rst_n) (axi_awvalid || axi_arvalid) |-> started)
  else $error("el_rsm_chk: DRAM request before initialization started");

  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> axi_rready)
  else $error("el_rsm_chk: read data refused");

  // ==========================================================================
  // Unit rules
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) tcp_ready |-> initialized || init_done)
  else $error("el_rsm_chk: command accepted before initialization");

  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> !initialized)
  else $error("el_rsm_chk: second init_done");

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |->
                   ((fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_REINJECT) ||
                    (fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_NAK)))
  else $error("el_rsm_chk: record type other than REINJECT or HOLD_NAK");

  // The pins of one engine are checked by el_rsm_ctl_chk; here every pin
  // given back was taken and every record's flow holds one
  function automatic int pins_of(input logic [EL_FLOW_W-1:0] flow);
    return pins.exists(int'(flow)) ? pins[int'(flow)] : 0;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) fc_op_valid && (fc_op == EL_FCOP_UNPIN) |->
                   (pins_of(fc_op_flow) >= 1))
  else $error("el_rsm_chk: UNPIN of flow %0d without a pin", fc_op_flow);

  assert property (@(posedge clk) disable iff (!rst_n) fc_op_valid |->
                   (fc_op == EL_FCOP_PIN) || (fc_op == EL_FCOP_UNPIN))
  else $error("el_rsm_chk: pin operation other than PIN or UNPIN");

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> (pins_of(fc_flow) >= 1))
  else $error("el_rsm_chk: record without a pin on its flow");

  // el_pbuf returns one id for every frame written, in order
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_id_valid |-> id_owed)
  else $error("el_rsm_chk: packet id returned for no frame");

  assert property (@(posedge clk) disable iff (!rst_n) pbuf_wr_valid |->
                   (pbuf_wr_bytes != 0) && (pbuf_wr_bytes <= 32) &&
                   (pbuf_wr_last || (pbuf_wr_bytes == 32)))
  else $error("el_rsm_chk: byte count out of range");

  assert property (@(posedge clk) disable iff (!rst_n) idle |->
                   (writes_open.size() == 0) && (pins_total == 0) && !axi_awvalid && !axi_arvalid)
  else $error("el_rsm_chk: idle with work outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) !evq_valid)
  else $error("el_rsm_chk: event from el_rsm");

  // HELD is checked against the model by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_held = cnt_inc[0];
  /* verilator lint_on UNUSEDSIGNAL */

  // HOLD_REFUSED is counted by el_pbuf from the refusal record
  assert property (@(posedge clk) disable iff (!rst_n) !cnt_inc[1])
  else $error("el_rsm_chk: HOLD_REFUSED strobed");

  // ==========================================================================
  // Error responses
  // ==========================================================================
  wire fc_lost = (fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_REINJECT) &&
      fc_pkt[EL_PKT_AUX_LSB+EL_RSM_AUX_LOST] && !fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN];

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid && fc_lost |->
                   (fc_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] == '0) &&
                   (fc_pkt[EL_PKT_LEN_LSB+:EL_LEN_W] == '0))
  else $error("el_rsm_chk: lost record with a frame");

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid && fc_ready && fc_lost |=> !cnt_inc[2])
  else $error("el_rsm_chk: lost record counted RELEASED");

  // A block goes back to the free cache with every write answered
  logic put_pending;
  longint put_first;

  always_comb begin
    put_first = longint'(cfg_block_base) + longint'(put_block) * 2048;
    put_pending = 1'b0;
    foreach (writes_open[i]) begin
      if ((writes_open[i].first <= put_first + 2047) && (put_first <= writes_open[i].last)) begin
        put_pending = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) put_valid && put_ready |-> !put_pending)
  else $error("el_rsm_chk: block returned with a write outstanding");

  // A hold returns a block whose write failed before it ends, and only the
  // hold's own block is written, so one mark is ever in use
  assert property (@(posedge clk) disable iff (!rst_n) $countones(mark_valid) <= 1)
  else $error("el_rsm_chk: more than one block marked");

  // ==========================================================================
  // Kept conflicts
  // ==========================================================================
  // A kept conflicting segment keeps one range, so it never reaches past a
  // later held segment
  wire fc_kept_conflict = (fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_NAK) &&
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEPT] && fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_CONFLICT];

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid && fc_kept_conflict |-> !list_split)
  else $error("el_rsm_chk: conflicting segment kept past a later held segment");

  // The free that answers a kept conflict's hold carries the mark, and the
  // notice to el_tcp follows it for the same frame. Every other free and
  // notice carries none.
  logic                   kept_pending;
  logic [EL_PKT_ID_W-1:0] kept_pkt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_pending <= 1'b0;
      kept_pkt     <= '0;
    end else if (pbuf_vd_valid && pbuf_vd_ready && pbuf_vd_kept) begin
      kept_pending <= 1'b1;
      kept_pkt     <= pbuf_vd_pkt;
    end else if (fc_valid && fc_ready && fc_kept_conflict) begin
      kept_pending <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pbuf_vd_valid && pbuf_vd_kept |-> !kept_pending)
  else $error("el_rsm_chk: kept free of packet %0d before the notice of the last one", pbuf_vd_pkt);

  assert property (@(posedge clk) disable iff (!rst_n) fc_valid && fc_kept_conflict |->
                   kept_pending && (fc_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] == kept_pkt))
  else $error("el_rsm_chk: kept-conflict notice without a kept free of its frame");

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !kept_pending)
  else $error("el_rsm_chk: idle with a kept free whose notice was not sent");

  // ==========================================================================
  // Engines and stale slots
  // ==========================================================================
  localparam int ENGINES = EL_RSM_ENGINES;
  localparam int STALE = EL_RSM_STALE_SLOTS;

  // The commands of one slot run one at a time
  for (genvar i = 0; i < ENGINES; i++) begin : g_engine_pair
    for (genvar j = i + 1; j < ENGINES; j++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n) !eng_idle[i] && !eng_idle[j] |->
                       (eng_slots[i*EL_SLOT_W+:EL_SLOT_W] != eng_slots[j*EL_SLOT_W+:EL_SLOT_W]))
      else $error("el_rsm_chk: engines %0d and %0d run commands of one slot", i, j);
    end
  end

  // Write responses come one per cycle, and only they change the table
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({stale_add, stale_remove}))
  else $error("el_rsm_chk: two stale-slot updates in one cycle");

  for (genvar i = 0; i < STALE; i++) begin : g_stale
    // An entry clears only when an engine writes the record of its slot
    assert property (@(posedge clk) disable iff (!rst_n) stale_valid[i] && !(|stale_remove) |=> stale_valid[i])
    else $error("el_rsm_chk: stale slot %0d cleared without a fresh record", i);

    // An entry is set only when a record is given up
    assert property (@(posedge clk) disable iff (!rst_n) !stale_valid[i] && !(|stale_add) |=> !stale_valid[i])
    else $error("el_rsm_chk: stale slot %0d set without a given-up record", i);

    for (genvar j = i + 1; j < STALE; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) stale_valid[i] && stale_valid[j] |->
                       (stale_slots[i*EL_SLOT_W+:EL_SLOT_W] != stale_slots[j*EL_SLOT_W+:EL_SLOT_W]))
      else $error("el_rsm_chk: slot kept twice in stale entries %0d and %0d", i, j);
    end
  end

  // ==========================================================================
  // Free blocks
  // ==========================================================================
  // Blocks in the free cache or on the stack. Initialization frees every
  // block; a block given up with a stack beat or a stale record stays out of
  // use but is never taken again, so it may stay in the map.
  bit free_blocks[int];

  // The map is checked and updated in one process, in program order
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_blocks.delete();
    end else begin
      if (init_done) begin
        for (int b = 0; b < int'(cfg_blocks); b++) free_blocks[b] = 1'b1;
      end
      if (alloc_valid && alloc_ready) begin
        assert (free_blocks.exists(int'(alloc_block)))
        else $error("el_rsm_chk: block %0d handed out while in use", alloc_block);
        free_blocks.delete(int'(alloc_block));
      end
      if (put_valid && put_ready) begin
        assert (!free_blocks.exists(int'(put_block)))
        else $error("el_rsm_chk: block %0d returned while free", put_block);
        free_blocks[int'(put_block)] = 1'b1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind el_rsm el_rsm_chk u_el_rsm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tcp_valid    (tcp_valid),
    .tcp_ready    (tcp_ready),
    .tcp_op       (tcp_op),
    .tcp_pkt      (tcp_pkt),
    .tcp_flow     (tcp_flow),
    .tcp_slot     (tcp_slot),
    .tcp_seq      (tcp_seq),
    .fc_valid     (fc_valid),
    .fc_ready     (fc_ready),
    .fc_pkt       (fc_pkt),
    .fc_flow      (fc_flow),
    .fc_op_valid  (fc_op_valid),
    .fc_op_ready  (fc_op_ready),
    .fc_op        (fc_op),
    .fc_op_flow   (fc_op_flow),
    .pbuf_rd_valid(pbuf_rd_valid),
    .pbuf_rd_ready(pbuf_rd_ready),
    .pbuf_rd_cell (pbuf_rd_cell),
    .pbuf_rd_word (pbuf_rd_word),
    .pbuf_rd_tag  (pbuf_rd_tag),
    .pbuf_wr_valid(pbuf_wr_valid),
    .pbuf_wr_ready(pbuf_wr_ready),
    .pbuf_wr_data (pbuf_wr_data),
    .pbuf_wr_bytes(pbuf_wr_bytes),
    .pbuf_wr_last (pbuf_wr_last),
    .pbuf_wr_port (pbuf_wr_port),
    .pbuf_vd_valid(pbuf_vd_valid),
    .pbuf_vd_ready(pbuf_vd_ready),
    .pbuf_vd_pkt  (pbuf_vd_pkt),
    .pbuf_vd_kept (pbuf_vd_kept),
    .axi_awvalid  (axi_awvalid),
    .axi_awready  (axi_awready),
    .axi_awtag    (axi_awtag),
    .axi_awaddr   (axi_awaddr),
    .axi_awlen    (axi_awlen),
    .axi_wvalid   (axi_wvalid),
    .axi_wready   (axi_wready),
    .axi_wdata    (axi_wdata),
    .axi_wlast    (axi_wlast),
    .axi_bvalid   (axi_bvalid),
    .axi_bready   (axi_bready),
    .axi_arvalid  (axi_arvalid),
    .axi_arready  (axi_arready),
    .axi_artag    (axi_artag),
    .axi_araddr   (axi_araddr),
    .axi_arlen    (axi_arlen),
    .axi_rvalid   (axi_rvalid),
    .axi_rready   (axi_rready),
    .evq_valid    (evq_valid),
    .init_start   (init_start),
    .init_done    (init_done),
    .cnt_inc      (cnt_inc),
    .idle         (idle),
    .pbuf_id_valid(pbuf_id_valid),
    .id_owed      (u_port.owed_count != '0),
    .put_valid    (put_valid),
    .put_ready    (put_ready),
    .mark_valid   (u_axi.mark_valid),
    .list_split   (g_engine[0].u_ctl.list_split),
    .cfg_blocks   (cfg_blocks),
    .cfg_block_base(cfg_block_base),
    .alloc_valid  (alloc_valid),
    .alloc_ready  (alloc_ready),
    .alloc_block  (alloc_block),
    .put_block    (put_block),
    .eng_idle     (eng_idle),
    .eng_slots    ({u_disp.engine_slot[2], u_disp.engine_slot[1], u_disp.engine_slot[0]}),
    .stale_add    (stale_add),
    .stale_remove (stale_remove),
    .stale_valid  (u_disp.stale_valid),
    .stale_slots  ({u_disp.stale_slot[3], u_disp.stale_slot[2], u_disp.stale_slot[1], u_disp.stale_slot[0]})
);
