// ============================================================================
// el_rsm_turn.v : engine turns at one shared port
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_turn #(
    parameter integer ENGINES  = EL_RSM_ENGINES,
    parameter integer ENGINE_W = EL_RSM_ENGINE_W,
    parameter integer BURST    = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire [ ENGINES-1:0] req,
    input  wire                ready,
    input  wire                last,
    output wire [ ENGINES-1:0] grant,
    output reg  [ENGINE_W-1:0] pick,
    output wire                valid,
    output wire                open
);

  // A grant stays while its transfer waits, and for a burst until its last
  // beat, so an offered transfer never changes.
  wire [ENGINES-1:0] turn;
  reg open_q;
  reg [ENGINES-1:0] owner_q;
  wire fire = valid && ready;

  assign grant = open_q ? owner_q : turn;
  assign valid = |(req & grant);
  assign open  = open_q;

  el_rr_arb #(
      .N(ENGINES)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .grant (turn),
      .accept(fire && last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      owner_q <= {ENGINES{1'b0}};
    end else begin
      if (BURST == 0) begin
        open_q <= valid && !ready;
      end else if (fire) begin
        open_q <= !last;
      end else if (valid) begin
        open_q <= 1'b1;
      end
      owner_q <= grant;
    end
  end

  integer position;
  always @* begin
    pick = {ENGINE_W{1'b0}};
    for (position = 0; position < ENGINES; position = position + 1) begin
      if (grant[position]) pick = position[ENGINE_W-1:0];
    end
  end

endmodule
