// ============================================================================
// el_ftbl_lock.v : bucket lock table of the flow table
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_lock (
    input wire clk,
    input wire rst_n,

    // lock set by an allocated operation
    input wire                   set_valid,
    input wire [ EL_FT_OP_W-1:0] set_op,
    input wire [EL_BUCKET_W-1:0] set_bucket1,
    input wire [EL_BUCKET_W-1:0] set_bucket2,
    input wire                   set_pair,

    // release by a finished operation
    input wire                  clear_valid,
    input wire [EL_FT_OP_W-1:0] clear_op,

    // release by a load whose key read has returned
    input wire                  unlock_valid,
    input wire [EL_FT_OP_W-1:0] unlock_op,

    // request at the head
    input  wire [EL_BUCKET_W-1:0] query_bucket1,
    input  wire [EL_BUCKET_W-1:0] query_bucket2,
    input  wire                   query_pair,
    input  wire [  EL_FT_OPS-1:0] query_skip,
    output wire                   query_busy,
    output wire [  EL_FT_OPS-1:0] query_hit_ops,
    output wire                   query_hit_tree,

    // operations accepted while their buckets are held
    input  wire                 wait_valid,
    output wire                 wait_room,
    output wire [EL_FT_OPS-1:0] op_waiting,

    // buckets claimed by the insert the engine takes next
    input  wire [EL_BUCKET_W-1:0] claim_bucket1,
    input  wire [EL_BUCKET_W-1:0] claim_bucket2,
    input  wire [  EL_FT_OPS-1:0] claim_skip,
    output wire                   claim_busy,

    // sweep bucket
    input  wire [EL_BUCKET_W-1:0] sweep_bucket,
    output wire                   sweep_busy,

    // kick-out path
    input  wire                    kick_set_valid,
    input  wire [EL_FT_NODE_W-1:0] kick_set_index,
    input  wire [ EL_BUCKET_W-1:0] kick_set_bucket,
    input  wire                    kick_clear_valid,
    input  wire [EL_FT_NODE_W-1:0] kick_clear_index,
    input  wire                    kick_clear_all,
    input  wire [ EL_BUCKET_W-1:0] kick_query_bucket,
    input  wire [   EL_FT_OPS-1:0] kick_query_skip,
    output wire                    kick_query_busy,

    // held locks
    output wire [EL_FT_OPS*EL_BUCKET_W-1:0] lock_bucket1,
    output wire [EL_FT_OPS*EL_BUCKET_W-1:0] lock_bucket2
);

  // ==========================================================================
  // Lock entries
  // ==========================================================================
  reg     [       EL_FT_OPS-1:0] lock_valid_q;
  reg     [       EL_FT_OPS-1:0] lock_pair_q;
  reg     [     EL_BUCKET_W-1:0] lock_first_q [       0:EL_FT_OPS-1];
  reg     [     EL_BUCKET_W-1:0] lock_second_q[       0:EL_FT_OPS-1];

  reg     [EL_FT_KICK_NODES-1:0] kick_valid_q;
  reg     [     EL_BUCKET_W-1:0] kick_bucket_q[0:EL_FT_KICK_NODES-1];

  integer                        index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_valid_q <= {EL_FT_KICK_NODES{1'b0}};
    end else if (kick_clear_all) begin
      kick_valid_q <= {EL_FT_KICK_NODES{1'b0}};
    end else begin
      if (kick_clear_valid) begin
        kick_valid_q[kick_clear_index] <= 1'b0;
      end
      if (kick_set_valid) begin
        kick_valid_q[kick_set_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (kick_set_valid) begin
      kick_bucket_q[kick_set_index] <= kick_set_bucket;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= {EL_FT_OPS{1'b0}};
      lock_pair_q  <= {EL_FT_OPS{1'b0}};
    end else begin
      if (clear_valid) begin
        lock_valid_q[clear_op] <= 1'b0;
      end
      if (unlock_valid) begin
        lock_valid_q[unlock_op] <= 1'b0;
      end
      if (set_valid) begin
        lock_valid_q[set_op] <= 1'b1;
        lock_pair_q[set_op]  <= set_pair;
      end
    end
  end

  // Bucket values are data: only entries with a valid bit are compared.
  always @(posedge clk) begin
    if (set_valid) begin
      lock_first_q[set_op]  <= set_bucket1;
      lock_second_q[set_op] <= set_bucket2;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  reg                 tree_hit;
  reg [EL_FT_OPS-1:0] op_hit;
  reg                 sweep_hit;
  reg                 kick_hit;
  reg                 claim_hit;

  always @(*) begin
    tree_hit  = 1'b0;
    op_hit    = {EL_FT_OPS{1'b0}};
    sweep_hit = 1'b0;
    kick_hit  = 1'b0;
    claim_hit = 1'b0;
    for (index = 0; index < EL_FT_KICK_NODES; index = index + 1) begin
      if (kick_valid_q[index]) begin
        if (kick_bucket_q[index] == query_bucket1) tree_hit = 1'b1;
        if (query_pair && kick_bucket_q[index] == query_bucket2) tree_hit = 1'b1;
        if (kick_bucket_q[index] == sweep_bucket) sweep_hit = 1'b1;
        if (kick_bucket_q[index] == kick_query_bucket) kick_hit = 1'b1;
      end
    end
    for (index = 0; index < EL_FT_OPS; index = index + 1) begin
      if (lock_valid_q[index]) begin
        if (!query_skip[index] && (lock_first_q[index] == query_bucket1 ||
            (lock_pair_q[index] && lock_second_q[index] == query_bucket1))) begin
          op_hit[index] = 1'b1;
        end
        if (!query_skip[index] && query_pair && (lock_first_q[index] == query_bucket2 ||
            (lock_pair_q[index] && lock_second_q[index] == query_bucket2))) begin
          op_hit[index] = 1'b1;
        end
        if (!claim_skip[index] && (lock_first_q[index] == claim_bucket1
            || lock_first_q[index] == claim_bucket2
            || (lock_pair_q[index] && (lock_second_q[index] == claim_bucket1
                                       || lock_second_q[index] == claim_bucket2)))) begin
          claim_hit = 1'b1;
        end
        if (lock_first_q[index] == sweep_bucket ||
            (lock_pair_q[index] && lock_second_q[index] == sweep_bucket)) begin
          sweep_hit = 1'b1;
        end
        if (!kick_query_skip[index] && (lock_first_q[index] == kick_query_bucket ||
            (lock_pair_q[index] && lock_second_q[index] == kick_query_bucket))) begin
          kick_hit = 1'b1;
        end
      end
    end
  end

  // An insert waiting for the kick-out engine reads its blocks again when
  // its own search starts, so its buckets may take moves meanwhile.

  // An operation locked in this cycle is not in the table yet, so the
  // kick-out engine also compares against it.
  wire kick_set_hit = set_valid && (set_bucket1 == kick_query_bucket
                                    || (set_pair && set_bucket2 == kick_query_bucket));

  assign query_busy = tree_hit || (|op_hit);
  assign claim_busy = claim_hit;
  assign query_hit_ops = op_hit;
  assign query_hit_tree = tree_hit;
  assign sweep_busy = sweep_hit;
  assign kick_query_busy = kick_hit || kick_set_hit;

  // ==========================================================================
  // Lock waits
  // ==========================================================================
  // A head whose buckets are held takes a wait entry with the set of
  // operations that hold them. The set drops an operation once its lock is
  // released or it waits for the kick-out engine, as the head's compare
  // does, and the waiting operation starts when the set is empty. A slot
  // index is out of the lock table for at least one cycle between two
  // operations, so a set never names a later request.
  localparam integer WAITS = EL_FT_LOCK_WAITS;

  reg     [     WAITS-1:0] wait_valid_q;
  reg     [EL_FT_OP_W-1:0] wait_op_q                               [0:WAITS-1];
  reg     [ EL_FT_OPS-1:0] wait_set_q                              [0:WAITS-1];
  wire    [ EL_FT_OPS-1:0] live_locks = lock_valid_q & ~query_skip;
  reg     [     WAITS-1:0] wait_take;
  reg                      wait_found;
  reg     [ EL_FT_OPS-1:0] waiting;
  integer                  wait_index;

  // lowest free entry
  always @(*) begin
    wait_found = 1'b0;
    for (wait_index = 0; wait_index < WAITS; wait_index = wait_index + 1) begin
      wait_take[wait_index] = wait_valid && !wait_valid_q[wait_index] && !wait_found;
      if (!wait_valid_q[wait_index]) wait_found = 1'b1;
    end
  end

  always @(*) begin
    waiting = {EL_FT_OPS{1'b0}};
    for (wait_index = 0; wait_index < WAITS; wait_index = wait_index + 1) begin
      if (wait_valid_q[wait_index]) waiting[wait_op_q[wait_index]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= {WAITS{1'b0}};
    end else begin
      for (wait_index = 0; wait_index < WAITS; wait_index = wait_index + 1) begin
        if (wait_take[wait_index]) begin
          wait_valid_q[wait_index] <= 1'b1;
        end else if (!(|(wait_set_q[wait_index] & live_locks))) begin
          wait_valid_q[wait_index] <= 1'b0;
        end
      end
    end
  end

  // The set is data: it is read only while its entry is valid.
  always @(posedge clk) begin
    for (wait_index = 0; wait_index < WAITS; wait_index = wait_index + 1) begin
      if (wait_take[wait_index]) begin
        wait_op_q[wait_index]  <= set_op;
        wait_set_q[wait_index] <= op_hit;
      end else begin
        wait_set_q[wait_index] <= wait_set_q[wait_index] & live_locks;
      end
    end
  end

  assign wait_room  = !(&wait_valid_q);
  assign op_waiting = waiting;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  genvar slot;
  generate
    for (slot = 0; slot < EL_FT_OPS; slot = slot + 1) begin : g_out
      assign lock_bucket1[slot*EL_BUCKET_W+:EL_BUCKET_W] = lock_first_q[slot];
      assign lock_bucket2[slot*EL_BUCKET_W+:EL_BUCKET_W] = lock_second_q[slot];
    end
  endgenerate

endmodule
