// ============================================================================
// el_disp_free.v : free packet slot from the used bits
// ============================================================================

`include "el_defs.vh"
`include "el_disp_defs.vh"

module el_disp_free (
    input wire clk,
    input wire rst_n,

    // packet slots held by a packet
    input wire [DISP_SLOTS-1:0] used,

    // next free slot
    output wire                    slot_valid,
    input  wire                    slot_take,
    output wire [EL_JOB_TAG_W-1:0] slot_id
);

  // ==========================================================================
  // Prefetched pair
  // ==========================================================================
  // Two free slots wait here, head in entry 0. A slot keeps its used bit
  // clear until the cycle after it is taken, so both entries are masked out
  // of the search.
  reg  [             1:0] free_pair_valid;
  reg  [EL_JOB_TAG_W-1:0] free_pair       [0:1];

  wire                    free_push;
  wire [EL_JOB_TAG_W-1:0] free_pick;

  reg                     free_last_valid;
  reg  [  DISP_FREE_GROUP_ID_W-1:0] free_last_group;

  // ==========================================================================
  // Stage 1: first free slot of each group of 16
  // ==========================================================================
  reg  [  DISP_SLOTS-1:0] free_open;

  always @(*) begin
    free_open = ~used;
    if (free_pair_valid[0]) free_open[free_pair[0]] = 1'b0;
    if (free_pair_valid[1]) free_open[free_pair[1]] = 1'b0;
  end

  reg [ DISP_FREE_GROUPS-1:0] free_any_s1;
  reg [DISP_FREE_GROUP_W-1:0] free_first_s1[0:DISP_FREE_GROUPS-1];

  genvar gg;
  generate
    for (gg = 0; gg < DISP_FREE_GROUPS; gg = gg + 1) begin : g_group
      reg [DISP_FREE_GROUP_NODES-1:0] free_node_any;
      reg [DISP_FREE_GROUP_W-1:0] free_node_first[0:DISP_FREE_GROUP_NODES-1];
      integer n;

      // find-first tree, lower half wins
      always @(*) begin
        for (n = 0; n < DISP_FREE_GROUP_SLOTS; n = n + 1) begin
          free_node_any[DISP_FREE_GROUP_SLOTS-1+n]   = free_open[gg*DISP_FREE_GROUP_SLOTS+n];
          free_node_first[DISP_FREE_GROUP_SLOTS-1+n] = n[DISP_FREE_GROUP_W-1:0];
        end
        for (n = DISP_FREE_GROUP_SLOTS - 2; n >= 0; n = n - 1) begin
          free_node_any[n] = free_node_any[2*n+1] || free_node_any[2*n+2];
          free_node_first[n] = free_node_any[2*n+1] ? free_node_first[2*n+1] :
                                                      free_node_first[2*n+2];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) free_any_s1[gg] <= 1'b0;
        else free_any_s1[gg] <= free_node_any[0];
      end

      always @(posedge clk) begin
        free_first_s1[gg] <= free_node_first[0];
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 2: first group with a free slot
  // ==========================================================================
  // Stage 1 did not yet see the slot pushed in the previous cycle, so that
  // slot's whole group sits out one cycle. The next group is taken instead,
  // and a refill every cycle continues while two groups hold free slots.
  reg     [   DISP_FREE_TOP_NODES-1:0] free_top_any;
  reg     [EL_JOB_TAG_W-1:0] free_top_id  [0:DISP_FREE_TOP_NODES-1];
  integer                    t;

  always @(*) begin
    for (t = 0; t < DISP_FREE_GROUPS; t = t + 1) begin
      free_top_any[DISP_FREE_GROUPS-1+t] = free_any_s1[t] &&
          !(free_last_valid && (free_last_group == t[DISP_FREE_GROUP_ID_W-1:0]));
      free_top_id[DISP_FREE_GROUPS-1+t] = {t[DISP_FREE_GROUP_ID_W-1:0], free_first_s1[t]};
    end
    for (t = DISP_FREE_GROUPS - 2; t >= 0; t = t - 1) begin
      free_top_any[t] = free_top_any[2*t+1] || free_top_any[2*t+2];
      free_top_id[t]  = free_top_any[2*t+1] ? free_top_id[2*t+1] : free_top_id[2*t+2];
    end
  end

  assign free_pick = free_top_id[0];
  assign free_push = free_top_any[0] && !free_pair_valid[1];

  // ==========================================================================
  // Pair update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pair_valid <= 2'b00;
      free_last_valid <= 1'b0;
    end else begin
      free_last_valid <= free_push;
      if (free_push && !slot_take) free_pair_valid <= {free_pair_valid[0], 1'b1};
      else if (slot_take && !free_push) free_pair_valid <= {1'b0, free_pair_valid[1]};
    end
  end

  always @(posedge clk) begin
    free_last_group <= free_pick[EL_JOB_TAG_W-1:DISP_FREE_GROUP_W];
    if (slot_take) free_pair[0] <= free_pair[1];
    if (free_push) begin
      if (slot_take || !free_pair_valid[0]) free_pair[0] <= free_pick;
      else free_pair[1] <= free_pick;
    end
  end

  assign slot_valid = free_pair_valid[0];
  assign slot_id    = free_pair[0];

endmodule
