// ============================================================================
// el_rsm_port.v : record, pin, frame and block ports shared by the engines
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_port #(
    parameter integer ENGINES  = EL_RSM_ENGINES,
    parameter integer ENGINE_W = EL_RSM_ENGINE_W
) (
    input wire clk,
    input wire rst_n,

    // re-injected, refused and compare records
    input  wire [          ENGINES-1:0] eng_fc_valid,
    output wire [          ENGINES-1:0] eng_fc_ready,
    input  wire [ ENGINES*EL_PKT_W-1:0] eng_fc_pkt,
    input  wire [ENGINES*EL_FLOW_W-1:0] eng_fc_flow,
    output wire                         fc_valid,
    input  wire                         fc_ready,
    output wire [         EL_PKT_W-1:0] fc_pkt,
    output wire [        EL_FLOW_W-1:0] fc_flow,
    output wire [         ENGINE_W-1:0] fc_engine,

    // pins
    input  wire [          ENGINES-1:0] eng_op_valid,
    output wire [          ENGINES-1:0] eng_op_ready,
    input  wire [ENGINES*EL_FCOP_W-1:0] eng_op,
    input  wire [ENGINES*EL_FLOW_W-1:0] eng_op_flow,
    output wire                         fc_op_valid,
    input  wire                         fc_op_ready,
    output wire [        EL_FCOP_W-1:0] fc_op,
    output wire [        EL_FLOW_W-1:0] fc_op_flow,

    // frames written to el_pbuf and their packet ids
    input  wire [           ENGINES-1:0] eng_wr_valid,
    output wire [           ENGINES-1:0] eng_wr_ready,
    input  wire [ ENGINES*EL_WORD_W-1:0] eng_wr_data,
    input  wire [ENGINES*EL_BYTES_W-1:0] eng_wr_bytes,
    input  wire [           ENGINES-1:0] eng_wr_last,
    input  wire [ ENGINES*EL_PORT_W-1:0] eng_wr_port,
    output wire [           ENGINES-1:0] eng_id_valid,
    output wire                          pbuf_wr_valid,
    input  wire                          pbuf_wr_ready,
    output wire [         EL_WORD_W-1:0] pbuf_wr_data,
    output wire [        EL_BYTES_W-1:0] pbuf_wr_bytes,
    output wire                          pbuf_wr_last,
    output wire [         EL_PORT_W-1:0] pbuf_wr_port,
    input  wire                          pbuf_id_valid,

    // frees of stored frames
    input  wire [            ENGINES-1:0] eng_vd_valid,
    output wire [            ENGINES-1:0] eng_vd_ready,
    input  wire [ENGINES*EL_PKT_ID_W-1:0] eng_vd_pkt,
    input  wire [            ENGINES-1:0] eng_vd_kept,
    output wire                           pbuf_vd_valid,
    input  wire                           pbuf_vd_ready,
    output wire [        EL_PKT_ID_W-1:0] pbuf_vd_pkt,
    output wire                           pbuf_vd_kept,

    // blocks returned to the free cache, and the granule whose mark clears
    input  wire [                   ENGINES-1:0] eng_put_valid,
    output wire [                   ENGINES-1:0] eng_put_ready,
    input  wire [ENGINES*EL_RSM_ENT_BLOCK_W-1:0] eng_put_block,
    input  wire [  ENGINES*EL_RSM_GRANULE_W-1:0] eng_put_granule,
    output wire                                  put_valid,
    input  wire                                  put_ready,
    output wire [        EL_RSM_ENT_BLOCK_W-1:0] put_block,
    output wire [          EL_RSM_GRANULE_W-1:0] put_granule,

    output wire idle
);

  // ==========================================================================
  // Records
  // ==========================================================================
  // Each port is taken in turns
  wire [ENGINES-1:0] fc_grant;
  wire [ENGINE_W-1:0] fc_pick;
  wire fc_open;

  el_rsm_turn #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W)
  ) u_fc_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eng_fc_valid),
      .ready(fc_ready),
      .last (1'b1),
      .grant(fc_grant),
      .pick (fc_pick),
      .valid(fc_valid),
      .open (fc_open)
  );

  assign fc_pkt       = eng_fc_pkt[fc_pick*EL_PKT_W+:EL_PKT_W];
  assign fc_flow      = eng_fc_flow[fc_pick*EL_FLOW_W+:EL_FLOW_W];
  assign fc_engine    = fc_pick;
  assign eng_fc_ready = fc_ready ? fc_grant : {ENGINES{1'b0}};

  // ==========================================================================
  // Pins
  // ==========================================================================
  wire [ENGINES-1:0] op_grant;
  wire [ENGINE_W-1:0] op_pick;
  wire op_open;

  el_rsm_turn #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W)
  ) u_op_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eng_op_valid),
      .ready(fc_op_ready),
      .last (1'b1),
      .grant(op_grant),
      .pick (op_pick),
      .valid(fc_op_valid),
      .open (op_open)
  );

  assign fc_op        = eng_op[op_pick*EL_FCOP_W+:EL_FCOP_W];
  assign fc_op_flow   = eng_op_flow[op_pick*EL_FLOW_W+:EL_FLOW_W];
  assign eng_op_ready = fc_op_ready ? op_grant : {ENGINES{1'b0}};

  // ==========================================================================
  // Frame writes
  // ==========================================================================
  // A frame keeps the port from its first word to its last, and el_pbuf
  // returns the ids in frame order, so each id goes to the oldest engine
  // whose last word has passed. An engine writes its next frame only after
  // its id, so at most one id per engine is owed.
  wire [ENGINES-1:0] wr_grant;
  wire [ENGINE_W-1:0] wr_pick;
  wire wr_open;
  wire wr_fire = pbuf_wr_valid && pbuf_wr_ready;

  el_rsm_turn #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .BURST   (1)
  ) u_wr_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eng_wr_valid),
      .ready(pbuf_wr_ready),
      .last (pbuf_wr_last),
      .grant(wr_grant),
      .pick (wr_pick),
      .valid(pbuf_wr_valid),
      .open (wr_open)
  );

  assign pbuf_wr_data  = eng_wr_data[wr_pick*EL_WORD_W+:EL_WORD_W];
  assign pbuf_wr_bytes = eng_wr_bytes[wr_pick*EL_BYTES_W+:EL_BYTES_W];
  assign pbuf_wr_last  = eng_wr_last[wr_pick];
  assign pbuf_wr_port  = eng_wr_port[wr_pick*EL_PORT_W+:EL_PORT_W];
  assign eng_wr_ready  = pbuf_wr_ready ? wr_grant : {ENGINES{1'b0}};

  // engines owed an id, oldest first
  localparam integer OWED_W = ENGINE_W + 1;

  reg [ENGINE_W-1:0] owed_engine[0:ENGINES-1];
  reg [OWED_W-1:0] owed_count;
  wire owed_push = wr_fire && pbuf_wr_last;
  wire owed_pop = pbuf_id_valid && (owed_count != {OWED_W{1'b0}});
  wire [ENGINE_W-1:0] owed_head = owed_engine[0];
  wire [OWED_W-1:0] owed_join = owed_count - {{(OWED_W - 1) {1'b0}}, owed_pop};
  wire [ENGINE_W-1:0] owed_slot = owed_join[ENGINE_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_owed = owed_join[OWED_W-1];
  /* verilator lint_on UNUSEDSIGNAL */
  integer owed_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_count <= {OWED_W{1'b0}};
    end else begin
      owed_count <= owed_count + {{(OWED_W - 1) {1'b0}}, owed_push} -
          {{(OWED_W - 1) {1'b0}}, owed_pop};
    end
  end

  always @(posedge clk) begin
    for (owed_index = 0; owed_index < ENGINES; owed_index = owed_index + 1) begin
      if (owed_pop && (owed_index + 1 < ENGINES)) begin
        owed_engine[owed_index] <= owed_engine[(owed_index+1)%ENGINES];
      end
    end
    if (owed_push) owed_engine[owed_slot] <= wr_pick;
  end

  assign eng_id_valid = owed_pop ? ({{(ENGINES - 1) {1'b0}}, 1'b1} << owed_head) : {ENGINES{1'b0}};

  // ==========================================================================
  // Frees of stored frames
  // ==========================================================================
  wire [ENGINES-1:0] vd_grant;
  wire [ENGINE_W-1:0] vd_pick;
  wire vd_open;

  el_rsm_turn #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W)
  ) u_vd_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eng_vd_valid),
      .ready(pbuf_vd_ready),
      .last (1'b1),
      .grant(vd_grant),
      .pick (vd_pick),
      .valid(pbuf_vd_valid),
      .open (vd_open)
  );

  assign pbuf_vd_pkt  = eng_vd_pkt[vd_pick*EL_PKT_ID_W+:EL_PKT_ID_W];
  assign pbuf_vd_kept = eng_vd_kept[vd_pick];
  assign eng_vd_ready = pbuf_vd_ready ? vd_grant : {ENGINES{1'b0}};

  // ==========================================================================
  // Blocks back to the free cache
  // ==========================================================================
  wire [ENGINES-1:0] put_grant;
  wire [ENGINE_W-1:0] put_pick;
  wire put_open;

  el_rsm_turn #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W)
  ) u_put_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (eng_put_valid),
      .ready(put_ready),
      .last (1'b1),
      .grant(put_grant),
      .pick (put_pick),
      .valid(put_valid),
      .open (put_open)
  );

  assign put_block     = eng_put_block[put_pick*EL_RSM_ENT_BLOCK_W+:EL_RSM_ENT_BLOCK_W];
  assign put_granule   = eng_put_granule[put_pick*EL_RSM_GRANULE_W+:EL_RSM_GRANULE_W];
  assign eng_put_ready = put_ready ? put_grant : {ENGINES{1'b0}};

  // single transfers need no open flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_open = ^{fc_open, op_open, vd_open, put_open};
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = !wr_open && (owed_count == {OWED_W{1'b0}});

endmodule
