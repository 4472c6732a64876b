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

  function automatic [ENGINE_W-1:0] index_of(input [ENGINES-1:0] onehot);
    integer position;
    begin
      index_of = {ENGINE_W{1'b0}};
      for (position = 0; position < ENGINES; position = position + 1) begin
        if (onehot[position]) index_of = position[ENGINE_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================
  // Each port is taken in turns. A grant stays while its transfer waits,
  // so an offered transfer never changes.
  wire [ENGINES-1:0] fc_turn;
  reg fc_hold_q;
  reg [ENGINES-1:0] fc_held_q;
  wire [ENGINES-1:0] fc_grant = fc_hold_q ? fc_held_q : fc_turn;
  wire [ENGINE_W-1:0] fc_pick = index_of(fc_grant);

  el_rr_arb #(
      .N(ENGINES)
  ) u_fc_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (eng_fc_valid),
      .grant (fc_turn),
      .accept(fc_valid && fc_ready)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_hold_q <= 1'b0;
      fc_held_q <= {ENGINES{1'b0}};
    end else begin
      fc_hold_q <= fc_valid && !fc_ready;
      fc_held_q <= fc_grant;
    end
  end

  assign fc_valid     = |(eng_fc_valid & fc_grant);
  assign fc_pkt       = eng_fc_pkt[fc_pick*EL_PKT_W+:EL_PKT_W];
  assign fc_flow      = eng_fc_flow[fc_pick*EL_FLOW_W+:EL_FLOW_W];
  assign fc_engine    = fc_pick;
  assign eng_fc_ready = fc_ready ? fc_grant : {ENGINES{1'b0}};

  // ==========================================================================
  // Pins
  // ==========================================================================
  wire [ENGINES-1:0] op_turn;
  reg op_hold_q;
  reg [ENGINES-1:0] op_held_q;
  wire [ENGINES-1:0] op_grant = op_hold_q ? op_held_q : op_turn;
  wire [ENGINE_W-1:0] op_pick = index_of(op_grant);

  el_rr_arb #(
      .N(ENGINES)
  ) u_op_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (eng_op_valid),
      .grant (op_turn),
      .accept(fc_op_valid && fc_op_ready)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_hold_q <= 1'b0;
      op_held_q <= {ENGINES{1'b0}};
    end else begin
      op_hold_q <= fc_op_valid && !fc_op_ready;
      op_held_q <= op_grant;
    end
  end

  assign fc_op_valid  = |(eng_op_valid & op_grant);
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
  wire [ENGINES-1:0] wr_turn;
  reg wr_open_q;
  reg [ENGINES-1:0] wr_owner_q;
  wire [ENGINES-1:0] wr_grant = wr_open_q ? wr_owner_q : wr_turn;
  wire [ENGINE_W-1:0] wr_pick = index_of(wr_grant);
  wire wr_fire = pbuf_wr_valid && pbuf_wr_ready;

  el_rr_arb #(
      .N(ENGINES)
  ) u_wr_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (eng_wr_valid),
      .grant (wr_turn),
      .accept(wr_fire && pbuf_wr_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q  <= 1'b0;
      wr_owner_q <= {ENGINES{1'b0}};
    end else begin
      if (wr_fire) begin
        wr_open_q <= !pbuf_wr_last;
      end else if (pbuf_wr_valid) begin
        wr_open_q <= 1'b1;
      end
      wr_owner_q <= wr_grant;
    end
  end

  assign pbuf_wr_valid = |(eng_wr_valid & wr_grant);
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
  wire [ENGINES-1:0] vd_turn;
  reg vd_hold_q;
  reg [ENGINES-1:0] vd_held_q;
  wire [ENGINES-1:0] vd_grant = vd_hold_q ? vd_held_q : vd_turn;
  wire [ENGINE_W-1:0] vd_pick = index_of(vd_grant);

  el_rr_arb #(
      .N(ENGINES)
  ) u_vd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (eng_vd_valid),
      .grant (vd_turn),
      .accept(pbuf_vd_valid && pbuf_vd_ready)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vd_hold_q <= 1'b0;
      vd_held_q <= {ENGINES{1'b0}};
    end else begin
      vd_hold_q <= pbuf_vd_valid && !pbuf_vd_ready;
      vd_held_q <= vd_grant;
    end
  end

  assign pbuf_vd_valid = |(eng_vd_valid & vd_grant);
  assign pbuf_vd_pkt   = eng_vd_pkt[vd_pick*EL_PKT_ID_W+:EL_PKT_ID_W];
  assign pbuf_vd_kept  = eng_vd_kept[vd_pick];
  assign eng_vd_ready  = pbuf_vd_ready ? vd_grant : {ENGINES{1'b0}};

  // ==========================================================================
  // Blocks back to the free cache
  // ==========================================================================
  wire [ENGINES-1:0] put_turn;
  reg put_hold_q;
  reg [ENGINES-1:0] put_held_q;
  wire [ENGINES-1:0] put_grant = put_hold_q ? put_held_q : put_turn;
  wire [ENGINE_W-1:0] put_pick = index_of(put_grant);

  el_rr_arb #(
      .N(ENGINES)
  ) u_put_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (eng_put_valid),
      .grant (put_turn),
      .accept(put_valid && put_ready)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      put_hold_q <= 1'b0;
      put_held_q <= {ENGINES{1'b0}};
    end else begin
      put_hold_q <= put_valid && !put_ready;
      put_held_q <= put_grant;
    end
  end

  assign put_valid     = |(eng_put_valid & put_grant);
  assign put_block     = eng_put_block[put_pick*EL_RSM_ENT_BLOCK_W+:EL_RSM_ENT_BLOCK_W];
  assign put_granule   = eng_put_granule[put_pick*EL_RSM_GRANULE_W+:EL_RSM_GRANULE_W];
  assign eng_put_ready = put_ready ? put_grant : {ENGINES{1'b0}};

  assign idle          = !wr_open_q && (owed_count == {OWED_W{1'b0}});

endmodule
