// ============================================================================
// el_rsm_seq.v : reassembly command sequencer
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_seq (
    input wire clk,
    input wire rst_n,

    // command
    input  wire                      tcp_fire,
    input  wire [     EL_RSOP_W-1:0] tcp_op,
    input  wire                      tcp_compare,
    input  wire                      tcp_fresh,
    input  wire                      tcp_stale,
    input  wire                      stale_no_room,
    input  wire                      cmd_keep,
    input  wire                      oversize,
    input  wire                      overlong,
    output reg  [EL_RSM_STATE_W-1:0] state,
    output reg  [     EL_RSOP_W-1:0] cmd_op,
    output reg                       cmd_compare,
    output reg                       conflict,
    output reg                       refuse,
    output reg                       stored,
    output reg                       early,
    output reg                       list_lost,
    output reg                       failed,
    output reg                       list_beat,
    output wire                      list_given_up,
    output reg  [               2:0] cnt_inc,

    // list record
    input wire list_beat_fire,
    input wire rd_error,
    input wire rd_last,
    input wire scan_busy,
    input wire list_full,
    input wire list_all_held,
    input wire list_fin_conflict,
    input wire list_split,
    input wire ovl_any,
    input wire rel_any,
    input wire rel_last,

    // copies and compare
    input wire early_take,
    input wire copy_fin,
    input wire load_done,
    input wire cmp_busy,
    input wire cmp_differ,
    input wire cmp_failed,
    input wire blk_done,
    input wire blk_lost,
    input wire blk_wrote,
    input wire id_have,

    // handshakes
    input  wire rq_ready,
    input  wire wq_ready,
    input  wire w_ready,
    input  wire list_b_valid,
    input  wire list_b_error,
    input  wire alloc_valid,
    input  wire pool_empty,
    input  wire put_fire,
    output reg  put_armed,
    input  wire mark_pending,
    input  wire mark_hit,
    input  wire pbuf_vd_ready,
    input  wire fc_ready,
    input  wire fc_op_ready
);

  reg cmd_fresh;
  reg list_error;
  reg [1:0] list_tries;
  reg [1:0] write_tries;
  reg write_failed;

  wire cmd_hold = (cmd_op == EL_RSOP_HOLD);
  wire cmd_check = cmd_hold || cmd_compare;
  wire list_w_fire = (state == EL_RSM_S_LIST_W) && w_ready;

  assign list_given_up = (state == EL_RSM_S_LIST_B) && list_b_valid && list_b_error &&
      (write_tries == EL_RSM_RETRIES) && !stale_no_room;

  // ==========================================================================
  // Transitions
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= EL_RSM_S_IDLE;
      cmd_op <= EL_RSOP_HOLD;
      cmd_compare <= 1'b0;
      cmd_fresh <= 1'b0;
      list_beat <= 1'b0;
      cnt_inc <= 3'd0;
      put_armed <= 1'b0;
      // Command flags
      {refuse, conflict, stored, early, list_lost, failed, list_error, write_failed} <= 8'd0;
      {list_tries, write_tries} <= 4'd0;
    end else begin
      // FREE loads the granule of each block one cycle before its put
      put_armed <= (state == EL_RSM_S_PUT) && !put_fire;
      cnt_inc   <= 3'd0;
      // Early copy of a hold
      early     <= early || early_take;
      case (state)
        EL_RSM_S_IDLE: begin
          // Command flags
          {refuse, conflict, stored, early, list_lost, failed, list_error, write_failed} <= 8'd0;
          {list_tries, write_tries} <= 4'd0;
          if (tcp_fire) begin
            cmd_op      <= tcp_op;
            cmd_compare <= tcp_compare;
            cmd_fresh   <= tcp_fresh;
            // A record whose writes all failed is never read again, so the
            // command ends as after four failed reads
            list_lost   <= !tcp_fresh && tcp_stale;
            failed      <= !tcp_fresh && tcp_stale;
            state       <= (tcp_fresh || tcp_stale) ? EL_RSM_S_SCAN_GO : EL_RSM_S_LIST_REQ;
          end
        end
        EL_RSM_S_LIST_REQ: begin
          list_beat <= 1'b0;
          if (rq_ready) begin
            state <= EL_RSM_S_LIST_RD;
          end
        end
        EL_RSM_S_LIST_RD: begin
          // A failed read is tried again. Once the tries are used up the
          // record is taken as lost: it is neither used nor written back.
          if (list_beat_fire) begin
            list_beat <= 1'b1;
            if (rd_error) begin
              list_error <= 1'b1;
            end
            if (rd_last && (list_error || rd_error) && (list_tries != EL_RSM_RETRIES)) begin
              list_tries <= list_tries + 1'b1;
              list_error <= 1'b0;
              state      <= EL_RSM_S_LIST_REQ;
            end else if (rd_last) begin
              list_lost <= list_error || rd_error;
              failed    <= list_error || rd_error;
              state     <= EL_RSM_S_SCAN_GO;
            end
          end
        end
        EL_RSM_S_SCAN_GO: begin
          state <= EL_RSM_S_SCAN;
        end
        EL_RSM_S_SCAN: begin
          if (!scan_busy) begin
            if (cmd_check) begin
              state <= EL_RSM_S_EVAL;
            end else if (list_lost) begin
              state <= (cmd_op == EL_RSOP_FREE) ? EL_RSM_S_IDLE : EL_RSM_S_PIN;
            end else begin
              state <= EL_RSM_S_LIST_AW;
            end
          end
        end
        EL_RSM_S_EVAL: begin
          state <= EL_RSM_S_DECIDE;
        end
        EL_RSM_S_DECIDE: begin
          // Data over a held FIN conflicts without a compare and is never kept
          if (cmd_compare && (list_lost || list_fin_conflict)) begin
            conflict <= !list_lost;
            state    <= EL_RSM_S_PIN;
          end else if (cmd_compare) begin
            state <= ovl_any ? EL_RSM_S_LOAD_INIT : EL_RSM_S_PIN;
          end else if (early && (list_full || ovl_any || list_all_held || list_fin_conflict ||
                                 list_lost)) begin
            state <= EL_RSM_S_DROP;
          end else if (write_failed || list_lost) begin
            // The frame is dropped; AXI_ERRORS counts the cause
            state <= EL_RSM_S_NAK;
          end else if (!overlong && list_fin_conflict) begin
            conflict <= 1'b1;
            state    <= EL_RSM_S_NAK;
          end else if (overlong || (!ovl_any && (list_full || oversize || list_all_held))) begin
            refuse <= 1'b1;
            state  <= EL_RSM_S_NAK;
          end else if (early) begin
            stored <= 1'b1;
            state  <= EL_RSM_S_COPY;
          end else begin
            state <= ovl_any ? EL_RSM_S_LOAD_INIT : EL_RSM_S_ALLOC;
          end
        end
        EL_RSM_S_DROP: begin
          if (put_fire) begin
            early <= 1'b0;
            state <= EL_RSM_S_DECIDE;
          end
        end
        EL_RSM_S_LOAD_INIT: begin
          state <= EL_RSM_S_LOAD;
        end
        EL_RSM_S_LOAD: begin
          if (load_done) begin
            state <= EL_RSM_S_CMP_NEXT;
          end
        end
        EL_RSM_S_CMP_NEXT: begin
          state <= (ovl_any && !cmp_differ && !cmp_failed) ? EL_RSM_S_CMP_WAIT : EL_RSM_S_CMP_END;
        end
        EL_RSM_S_CMP_WAIT: begin
          if (!cmp_busy) begin
            state <= EL_RSM_S_CMP_NEXT;
          end
        end
        EL_RSM_S_CMP_END: begin
          // Held bytes that could not be read decide nothing
          conflict <= cmp_differ && !cmp_failed;
          failed   <= cmp_failed;
          if (cmd_compare) begin
            state <= EL_RSM_S_PIN;
          end else if (cmp_failed) begin
            state <= EL_RSM_S_NAK;
          end else if ((cmp_differ && (!cmd_keep || list_split)) || (list_all_held && !cmp_differ) ||
                       list_full || oversize) begin
            // A full list, a frame too long to hold or a conflict that reaches
            // past a later held segment refuses only after the compare, so the
            // refusal reports a conflict. HOLD_REFUSED counts it only when it
            // would have been kept.
            refuse <= !cmp_differ || cmd_keep;
            state  <= EL_RSM_S_NAK;
          end else begin
            state <= EL_RSM_S_ALLOC;
          end
        end
        EL_RSM_S_ALLOC: begin
          // A record that could not be kept is not written, so the hold is
          // refused as for an empty pool
          if (stale_no_room) begin
            refuse <= 1'b1;
            state  <= EL_RSM_S_NAK;
          end else if (alloc_valid) begin
            stored <= 1'b1;
            state  <= EL_RSM_S_COPY;
          end else if (pool_empty) begin
            refuse <= 1'b1;
            state  <= EL_RSM_S_NAK;
          end
        end
        EL_RSM_S_COPY: begin
          if (copy_fin) begin
            state <= EL_RSM_S_WACK;
          end
        end
        EL_RSM_S_WACK: begin
          // The segment is listed only after its block writes are answered.
          // A failed one puts the block back and drops the frame.
          if (!mark_pending && mark_hit) begin
            write_failed <= 1'b1;
            stored       <= 1'b0;
            state        <= EL_RSM_S_DROP;
          end else if (!mark_pending) begin
            state <= EL_RSM_S_LIST_AW;
          end
        end
        EL_RSM_S_VD: begin
          if (pbuf_vd_ready) begin
            state <= conflict ? EL_RSM_S_NAK : EL_RSM_S_UNPIN;
          end
        end
        EL_RSM_S_NAK: begin
          if (fc_ready) begin
            // A record never written is written empty, so a later read finds
            // it valid. Without a stale slot it stays unwritten, and the flow
            // still holds nothing, so its next hold does not read it either.
            state <= (cmd_fresh && !stored && !list_lost && !stale_no_room) ? EL_RSM_S_LIST_AW :
                EL_RSM_S_UNPIN;
          end
        end
        EL_RSM_S_PUT: begin
          if (!rel_any) begin
            state <= EL_RSM_S_IDLE;
          end
        end
        EL_RSM_S_LIST_AW: begin
          list_beat <= 1'b0;
          if (wq_ready) begin
            state <= EL_RSM_S_LIST_W;
          end
        end
        EL_RSM_S_LIST_W: begin
          if (list_w_fire) begin
            list_beat <= 1'b1;
            if (list_beat) begin
              state <= EL_RSM_S_LIST_B;
            end
          end
        end
        EL_RSM_S_LIST_B: begin
          // The command takes effect only once its record is written. A
          // failed write is repeated; after the last attempt the record in
          // DRAM is undefined, so the blocks it may list stay out of the pool.
          // A record whose slot could not be kept is written until a write
          // succeeds, because a later read of it could list a block twice.
          if (list_b_valid && list_b_error && ((write_tries != EL_RSM_RETRIES) || stale_no_room)) begin
            write_tries <= write_tries + {1'b0, (write_tries != EL_RSM_RETRIES)};
            state       <= EL_RSM_S_LIST_AW;
          end else if (list_b_valid && list_b_error) begin
            list_lost <= 1'b1;
            failed    <= 1'b1;
            stored    <= 1'b0;
            if (cmd_hold) begin
              state <= stored ? EL_RSM_S_NAK : EL_RSM_S_UNPIN;
            end else begin
              state <= (cmd_op == EL_RSOP_FREE) ? EL_RSM_S_IDLE : EL_RSM_S_PIN;
            end
          end else if (list_b_valid) begin
            cnt_inc[EL_RSM_CNT_HELD] <= cmd_hold && stored;
            if (cmd_hold) begin
              state <= stored ? EL_RSM_S_VD : EL_RSM_S_UNPIN;
            end else begin
              state <= (cmd_op == EL_RSOP_FREE) ? EL_RSM_S_PUT : EL_RSM_S_PIN;
            end
          end
        end
        EL_RSM_S_PIN: begin
          if (fc_op_ready) begin
            state <= cmd_compare ? EL_RSM_S_ANS :
                ((rel_any && !list_lost) ? EL_RSM_S_BLK_INIT : EL_RSM_S_VOID);
          end
        end
        EL_RSM_S_ANS, EL_RSM_S_VOID: begin
          if (fc_ready) begin
            state <= EL_RSM_S_UNPIN;
          end
        end
        EL_RSM_S_BLK_INIT: begin
          state <= EL_RSM_S_BLK;
        end
        EL_RSM_S_BLK: begin
          if (blk_done) begin
            state <= (blk_lost && !blk_wrote) ? EL_RSM_S_FC : EL_RSM_S_ID;
          end
        end
        EL_RSM_S_ID: begin
          if (id_have) begin
            state <= blk_lost ? EL_RSM_S_LOST_VD : EL_RSM_S_FC;
          end
        end
        EL_RSM_S_LOST_VD: begin
          if (pbuf_vd_ready) begin
            state <= EL_RSM_S_FC;
          end
        end
        EL_RSM_S_FC: begin
          if (fc_ready) begin
            cnt_inc[EL_RSM_CNT_RELEASED] <= !blk_lost;
            state <= EL_RSM_S_BLK_PUT;
          end
        end
        EL_RSM_S_BLK_PUT: begin
          if (put_fire) begin
            state <= rel_last ? EL_RSM_S_UNPIN : EL_RSM_S_BLK_INIT;
          end
        end
        default: begin
          if (fc_op_ready) begin
            state <= EL_RSM_S_IDLE;
          end
        end
      endcase
    end
  end

endmodule
