// ============================================================================
// el_ftbl_kick.v : kick-out path search and moves
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_kick #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    // insert waiting for a path
    input  wire                   start_valid,
    input  wire [ EL_FT_OP_W-1:0] start_op,
    input  wire [EL_BUCKET_W-1:0] start_bucket1,
    input  wire [EL_BUCKET_W-1:0] start_bucket2,
    output wire                   busy,
    output wire                   searching,
    output wire [ EL_FT_OP_W-1:0] kick_op,

    // request at the head that needs a bucket of the search
    input wire abort,

    // outcome
    output wire                 finish_valid,
    output wire                 finish_found,
    output wire                 finish_blocked,
    output wire                 finish_aborted,
    output wire                 finish_collided,
    output wire [EL_SLOT_W-1:0] finish_slot,
    output wire                 move_done,
    output wire [EL_SLOT_W-1:0] move_slot,

    // DRAM requests under the insert's tag
    output wire                    ar_request,
    output wire                    ar_block,
    output wire [            31:0] ar_offset,
    output wire [EL_AXI_LEN_W-1:0] ar_len,
    input  wire                    ar_taken,
    output wire                    aw_request,
    output wire                    aw_block,
    output wire [            31:0] aw_offset,
    output wire [EL_AXI_LEN_W-1:0] aw_len,
    output wire [  EL_FT_WD_W-1:0] aw_desc,
    output wire [ EL_BUCKET_W-1:0] aw_bucket,
    input  wire                    aw_taken,
    input  wire                    writes_done,
    input  wire                    writes_error,
    input  wire                    write_failed,

    // read data routed to the engine
    input  wire                     beat_valid,
    input  wire                     beat_error,
    input  wire                     beat_hit,
    input  wire [EL_AXI_DATA_W-1:0] beat_data,
    output wire                     beat_block,
    output wire                     beat_root,
    output wire [ EL_FT_NODE_W-1:0] beat_block_index,
    output wire [              1:0] beat_slot_index,

    // path locks
    output wire                    lock_set_valid,
    output wire [EL_FT_NODE_W-1:0] lock_set_index,
    output wire [ EL_BUCKET_W-1:0] lock_set_bucket,
    output wire                    lock_clear_valid,
    output wire [EL_FT_NODE_W-1:0] lock_clear_index,
    output wire                    lock_clear_all,
    output wire [ EL_BUCKET_W-1:0] lock_query_bucket,
    input  wire                    lock_query_busy,

    // slots whose loss is kept on chip
    output wire [EL_SLOT_W-1:0] lost_query_slot,
    input  wire                 lost_query_hit,

    // probe
    output wire                 probe_request,
    input  wire                 probe_taken,
    output wire [  EL_FP_W-1:0] probe_fp,
    output wire [EL_SLOT_W-1:0] probe_slot,
    input  wire                 probe_answer,
    input  wire                 probe_hit
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer BW = EL_BUCKET_W;
  localparam integer NODES = EL_FT_KICK_NODES;
  localparam integer NODE_W = EL_FT_NODE_W;
  localparam [BW-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  localparam [BW-1:0] BUCKET_ONE = 1;
  localparam [31:0] MOVES_WORD = EL_FT_KICK_MOVES;
  localparam [31:0] NODES_WORD = EL_FT_KICK_NODES;
  localparam [EL_FT_MOVE_W-1:0] MOVES = MOVES_WORD[EL_FT_MOVE_W-1:0];
  localparam [NODE_W:0] NODE_LIMIT = NODES_WORD[NODE_W:0];
  localparam [31:0] ROOTS_WORD = EL_FT_KICK_ROOTS;
  localparam [NODE_W:0] NODE_ROOTS = ROOTS_WORD[NODE_W:0];
  localparam [NODE_W-1:0] ROOT_SECOND = ROOTS_WORD[NODE_W-1:0] - 1'b1;

  // ==========================================================================
  // Search tree
  // ==========================================================================
  // Node n holds a bucket of the tree. Its victim sits in the parent bucket
  // at the entry of its link record and moves into node n's bucket. Nodes 0
  // and 1 are the insert's own buckets, locked by the insert. Buckets and
  // depths are flops because every pick compares or reads them; the link
  // records are read only by the moves and sit in a RAM.
  reg  [EL_FT_KICK_STATE_W-1:0] kick_state_q;
  reg  [        EL_FT_OP_W-1:0] kick_op_q;
  reg                           kick_found_q;
  reg                           kick_blocked_q;
  reg                           abort_q;
  reg                           collide_q;
  reg                           root_space_q;
  reg  [                   1:0] root_entry_q;
  reg                           clean_failed_q;
  reg  [ EL_FT_CLEAR_TRY_W-1:0] clean_tries_q;
  reg  [                BW-1:0] node_bucket_q                       [0:NODES-1];
  reg  [      EL_FT_MOVE_W-1:0] node_depth_q                        [0:NODES-1];
  reg  [              NODE_W:0] node_count_q;
  reg  [            NODE_W-1:0] read_node_q;
  reg  [            NODE_W-1:0] expand_q;
  reg  [                   1:0] try_q;
  reg  [                  63:0] kick_word_q                         [      0:3];
  reg  [            NODE_W-1:0] move_node_q;
  reg  [                   1:0] move_free_q;
  reg  [                   1:0] move_beat_q;
  reg  [         EL_SLOT_W-1:0] finish_slot_q;

  wire [            NODE_W-1:0] new_node = node_count_q[NODE_W-1:0];

  localparam [31:0] CLEAR_TRIES_WORD = EL_FT_CLEAR_TRIES;
  localparam [EL_FT_CLEAR_TRY_W-1:0] CLEAR_TRIES = CLEAR_TRIES_WORD[EL_FT_CLEAR_TRY_W-1:0];

  // The search states issue only block reads and probes, so it can stop at
  // the next state that waits for nothing.
  wire search_state = kick_state_q == EL_FT_KICK_READ || kick_state_q == EL_FT_KICK_READ_WAIT
                      || kick_state_q == EL_FT_KICK_LOAD || kick_state_q == EL_FT_KICK_CAPTURE
                      || kick_state_q == EL_FT_KICK_PICK || kick_state_q == EL_FT_KICK_PROBE
                      || kick_state_q == EL_FT_KICK_PROBE_WAIT;
  wire clean_retry = clean_failed_q && clean_tries_q != CLEAR_TRIES;

  // ==========================================================================
  // Candidate victim
  // ==========================================================================
  wire [BW-1:0] expand_bucket = node_bucket_q[expand_q];
  wire [63:0] try_word = kick_word_q[try_q];
  wire [EL_FP_W-1:0] try_fp = try_word[EL_SIGE_FP_LSB+:EL_FP_W];
  wire [BW-1:0] try_step_raw = (try_fp[22:0] ^ try_fp[46:24]) & BUCKET_MASK;
  wire [BW-1:0] try_step = (try_step_raw == {BW{1'b0}}) ? BUCKET_ONE : try_step_raw;
  wire [BW-1:0] try_bucket = expand_bucket ^ try_step;
  reg try_in_tree;
  integer tree_index;

  always @(*) begin
    try_in_tree = 1'b0;
    for (tree_index = 0; tree_index < NODES; tree_index = tree_index + 1) begin
      if (tree_index < node_count_q && node_bucket_q[tree_index] == try_bucket) begin
        try_in_tree = 1'b1;
      end
    end
  end

  wire try_room = node_count_q != NODE_LIMIT && node_depth_q[expand_q] != MOVES;
  // A slot in the lost-slot table stays in place like a held one, because
  // its entry in DRAM does not describe the flow.
  wire try_held = try_word[EL_SIGE_HELD] || lost_query_hit;
  wire try_usable = try_word[EL_SIGE_VALID] && !try_held && !try_in_tree && !lock_query_busy
                    && try_room;
  wire try_locked = try_word[EL_SIGE_VALID] && !try_held && !try_in_tree && lock_query_busy
                    && try_room;
  wire try_last = try_q == 2'd3;
  wire expand_last = {1'b0, expand_q} + 1'b1 == node_count_q;

  // free entry of an arriving block
  reg beat_space;
  reg [1:0] beat_space_entry;
  integer entry_index;

  always @(*) begin
    beat_space       = 1'b0;
    beat_space_entry = 2'd0;
    for (entry_index = 3; entry_index >= 0; entry_index = entry_index - 1) begin
      if (!beat_data[entry_index*64+EL_SIGE_VALID]) begin
        beat_space       = 1'b1;
        beat_space_entry = entry_index[1:0];
      end
    end
  end

  // ==========================================================================
  // Block copies for the expansion
  // ==========================================================================
  wire [EL_AXI_DATA_W-1:0] expand_block;

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(NODES)
  ) u_block (
      .clk  (clk),
      .re   (kick_state_q == EL_FT_KICK_LOAD),
      .raddr(expand_q),
      .rdata(expand_block),
      .we   (kick_state_q == EL_FT_KICK_READ_WAIT && beat_valid),
      .waddr(read_node_q),
      .wdata(beat_data)
  );

  // ==========================================================================
  // Link records of the nodes
  // ==========================================================================
  wire [EL_FT_LINK_W-1:0] move_link;

  el_ram_1r1w #(
      .WIDTH(EL_FT_LINK_W),
      .DEPTH(NODES)
  ) u_link (
      .clk  (clk),
      .re   (kick_state_q == EL_FT_KICK_MOVE_LOAD),
      .raddr(move_node_q),
      .rdata(move_link),
      .we   (kick_state_q == EL_FT_KICK_PROBE_WAIT && probe_answer && !probe_hit),
      .waddr(new_node),
      .wdata({try_word, try_q, expand_q})
  );

  wire [NODE_W-1:0] move_parent = move_link[0+:NODE_W];
  wire [       1:0] move_entry = move_link[NODE_W+:2];
  wire [      63:0] move_word = move_link[NODE_W+2+:64];

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire              move_last = node_depth_q[move_node_q] == {{(EL_FT_MOVE_W - 1) {1'b0}}, 1'b1};
  wire              read_root = read_node_q == {NODE_W{1'b0}} || read_node_q == ROOT_SECOND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_state_q   <= EL_FT_KICK_IDLE;
      kick_op_q      <= {EL_FT_OP_W{1'b0}};
      kick_found_q   <= 1'b0;
      kick_blocked_q <= 1'b0;
      abort_q        <= 1'b0;
      collide_q      <= 1'b0;
      root_space_q   <= 1'b0;
      root_entry_q   <= 2'd0;
      clean_failed_q <= 1'b0;
      clean_tries_q  <= {EL_FT_CLEAR_TRY_W{1'b0}};
      node_count_q   <= {(NODE_W + 1) {1'b0}};
      read_node_q    <= {NODE_W{1'b0}};
      expand_q       <= {NODE_W{1'b0}};
      try_q          <= 2'd0;
      move_node_q    <= {NODE_W{1'b0}};
      move_free_q    <= 2'd0;
      move_beat_q    <= 2'd0;
    end else begin
      // abort request of the head, kept until the search stops
      if (abort && search_state) begin
        abort_q <= 1'b1;
      end

      case (kick_state_q)
        EL_FT_KICK_IDLE: begin
          abort_q <= 1'b0;
          if (start_valid) collide_q <= 1'b0;
          if (start_valid) begin
            kick_op_q      <= start_op;
            kick_found_q   <= 1'b0;
            kick_blocked_q <= 1'b0;
            clean_tries_q  <= {EL_FT_CLEAR_TRY_W{1'b0}};
            node_count_q   <= NODE_ROOTS;
            read_node_q    <= {NODE_W{1'b0}};
            expand_q       <= {NODE_W{1'b0}};
            kick_state_q   <= EL_FT_KICK_READ;
          end
        end

        // block reads: the two roots first, then each new node
        EL_FT_KICK_READ: begin
          if (ar_taken) kick_state_q <= EL_FT_KICK_READ_WAIT;
          else if (abort_q) kick_state_q <= EL_FT_KICK_FINISH;
        end
        EL_FT_KICK_READ_WAIT: begin
          if (beat_valid) begin
            if (beat_error || abort_q) begin
              kick_blocked_q <= 1'b0;
              kick_state_q   <= EL_FT_KICK_FINISH;
            end else if (read_root && beat_hit) begin
              // A flow with the insert's fingerprint was stored in a root
              // bucket while the insert waited, which makes it a collision.
              kick_blocked_q <= 1'b0;
              collide_q      <= 1'b1;
              kick_state_q   <= EL_FT_KICK_FINISH;
            end else if (read_root && read_node_q == ROOT_SECOND && (root_space_q || beat_space)) begin
              // An entry freed in a root bucket while the insert waited takes
              // the new flow without a move, the first bucket's before the
              // second's.
              kick_blocked_q <= 1'b0;
              kick_found_q   <= 1'b1;
              kick_state_q   <= EL_FT_KICK_FINISH;
            end else if (read_root) begin
              root_space_q <= beat_space;
              root_entry_q <= beat_space_entry;
              read_node_q  <= ROOT_SECOND;
              kick_state_q <= (read_node_q == ROOT_SECOND) ? EL_FT_KICK_LOAD : EL_FT_KICK_READ;
            end else if (beat_space) begin
              kick_blocked_q <= 1'b0;
              abort_q        <= 1'b0;
              move_node_q    <= read_node_q;
              move_free_q    <= beat_space_entry;
              kick_state_q   <= EL_FT_KICK_MOVE_LOAD;
            end else begin
              if (try_last) begin
                try_q        <= 2'd0;
                kick_state_q <= expand_last ? EL_FT_KICK_FINISH : EL_FT_KICK_LOAD;
                expand_q     <= expand_q + 1'b1;
              end else begin
                try_q        <= try_q + 2'd1;
                kick_state_q <= EL_FT_KICK_PICK;
              end
            end
          end
        end

        // breadth-first expansion of one node
        EL_FT_KICK_LOAD: kick_state_q <= abort_q ? EL_FT_KICK_FINISH : EL_FT_KICK_CAPTURE;
        EL_FT_KICK_CAPTURE: begin
          try_q        <= 2'd0;
          kick_state_q <= abort_q ? EL_FT_KICK_FINISH : EL_FT_KICK_PICK;
        end
        EL_FT_KICK_PICK: begin
          if (try_locked) begin
            kick_blocked_q <= 1'b1;
          end
          if (abort_q) begin
            kick_state_q <= EL_FT_KICK_FINISH;
          end else if (try_usable) begin
            kick_state_q <= EL_FT_KICK_PROBE;
          end else if (try_last) begin
            try_q        <= 2'd0;
            expand_q     <= expand_q + 1'b1;
            kick_state_q <= expand_last ? EL_FT_KICK_FINISH : EL_FT_KICK_LOAD;
          end else begin
            try_q <= try_q + 2'd1;
          end
        end
        EL_FT_KICK_PROBE: begin
          if (probe_taken) kick_state_q <= EL_FT_KICK_PROBE_WAIT;
          else if (abort_q) kick_state_q <= EL_FT_KICK_FINISH;
        end
        EL_FT_KICK_PROBE_WAIT: begin
          if (probe_answer) begin
            if (abort_q) begin
              kick_state_q <= EL_FT_KICK_FINISH;
            end else if (probe_hit) begin
              if (try_last) begin
                try_q        <= 2'd0;
                expand_q     <= expand_q + 1'b1;
                kick_state_q <= expand_last ? EL_FT_KICK_FINISH : EL_FT_KICK_LOAD;
              end else begin
                try_q        <= try_q + 2'd1;
                kick_state_q <= EL_FT_KICK_PICK;
              end
            end else begin
              node_count_q <= node_count_q + 1'b1;
              read_node_q  <= new_node;
              kick_state_q <= EL_FT_KICK_READ;
            end
          end
        end

        // moves backwards from the free entry
        EL_FT_KICK_MOVE_LOAD: kick_state_q <= EL_FT_KICK_MOVE_READ;
        EL_FT_KICK_MOVE_READ: begin
          if (ar_taken) begin
            move_beat_q  <= 2'd0;
            kick_state_q <= EL_FT_KICK_MOVE_WAIT;
          end
        end
        EL_FT_KICK_MOVE_WAIT: begin
          if (beat_valid) begin
            move_beat_q <= move_beat_q + 2'd1;
            if (move_beat_q == 2'd3) begin
              kick_state_q <= (writes_error || beat_error) ? EL_FT_KICK_CLEAN
                                                           : EL_FT_KICK_MOVE_SLOT;
            end
          end
        end
        EL_FT_KICK_MOVE_SLOT: if (aw_taken) kick_state_q <= EL_FT_KICK_MOVE_SIG;
        EL_FT_KICK_MOVE_SIG:  if (aw_taken) kick_state_q <= EL_FT_KICK_MOVE_ACK;
        EL_FT_KICK_MOVE_ACK: begin
          if (writes_done) begin
            if (writes_error) begin
              kick_state_q <= EL_FT_KICK_CLEAN;
            end else if (move_last) begin
              kick_found_q <= 1'b1;
              kick_state_q <= EL_FT_KICK_FINISH;
            end else begin
              move_free_q  <= move_entry;
              move_node_q  <= move_parent;
              kick_state_q <= EL_FT_KICK_MOVE_LOAD;
            end
          end
        end

        // A failed move leaves its target entry cleared, which removes both a
        // half-written copy and the old copy of the flow moved before it. A
        // clear that fails is written again, up to the attempt limit.
        EL_FT_KICK_CLEAN: begin
          if (aw_taken) begin
            clean_failed_q <= 1'b0;
            clean_tries_q  <= clean_tries_q + 1'b1;
            kick_state_q   <= EL_FT_KICK_CLEAN_ACK;
          end
        end
        EL_FT_KICK_CLEAN_ACK: begin
          if (write_failed) begin
            clean_failed_q <= 1'b1;
          end
          if (writes_done) kick_state_q <= clean_retry ? EL_FT_KICK_CLEAN : EL_FT_KICK_FINISH;
        end
        default: kick_state_q <= EL_FT_KICK_IDLE;
      endcase
    end
  end

  // tree nodes and the blocks and slot in use
  always @(posedge clk) begin
    if (kick_state_q == EL_FT_KICK_CAPTURE) begin
      kick_word_q[0] <= expand_block[0+:64];
      kick_word_q[1] <= expand_block[64+:64];
      kick_word_q[2] <= expand_block[128+:64];
      kick_word_q[3] <= expand_block[192+:64];
    end
    if (kick_state_q == EL_FT_KICK_MOVE_ACK && writes_done && !writes_error && move_last) begin
      finish_slot_q <= {node_bucket_q[move_parent], move_entry};
    end
    if (kick_state_q == EL_FT_KICK_READ_WAIT && read_root && read_node_q == ROOT_SECOND) begin
      finish_slot_q <= root_space_q ? {node_bucket_q[0], root_entry_q}
                                    : {node_bucket_q[ROOT_SECOND], beat_space_entry};
    end
    if (kick_state_q == EL_FT_KICK_IDLE && start_valid) begin
      node_bucket_q[0] <= start_bucket1;
      node_bucket_q[1] <= start_bucket2;
      node_depth_q[0]  <= {EL_FT_MOVE_W{1'b0}};
      node_depth_q[1]  <= {EL_FT_MOVE_W{1'b0}};
    end
    if (kick_state_q == EL_FT_KICK_PROBE_WAIT && probe_answer && !probe_hit) begin
      node_bucket_q[new_node] <= try_bucket;
      node_depth_q[new_node]  <= node_depth_q[expand_q] + 1'b1;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire [EL_SLOT_W-1:0] source_slot = {node_bucket_q[move_parent], move_entry};
  wire [EL_SLOT_W-1:0] target_slot = {node_bucket_q[move_node_q], move_free_q};
  wire [EL_SLOT_W-1:0] try_slot = {expand_bucket, try_q};

  // offsets within the signature and slot arrays, added to the bases at issue
  function automatic [31:0] block_offset(input [BW-1:0] bucket);
    block_offset = {{(27 - BW) {1'b0}}, bucket, 5'd0};
  endfunction

  function automatic [31:0] slot_offset(input [EL_SLOT_W-1:0] slot);
    slot_offset = {{(25 - EL_SLOT_W) {1'b0}}, slot, 7'd0};
  endfunction

  reg [EL_FT_WD_W-1:0] desc;

  always @(*) begin
    desc = {EL_FT_WD_W{1'b0}};
    desc[EL_FT_WD_KICK_LSB] = 1'b1;
    if (kick_state_q == EL_FT_KICK_MOVE_SLOT) begin
      desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_KEY;
      desc[EL_FT_WD_LEN_LSB+:4]  = 4'd3;
    end else begin
      desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_SIG;
      desc[EL_FT_WD_MODE_LSB+:2] = (kick_state_q == EL_FT_KICK_CLEAN) ? EL_FT_SIG_CLEAR
                                                                      : EL_FT_SIG_SET;
      desc[EL_FT_WD_ENTRY_LSB+:2] = move_free_q;
      desc[EL_FT_WD_OP_LSB+:NODE_W] = move_node_q;
      desc[EL_FT_WD_VALUE_LSB+:64] = move_word;
    end
  end

  wire search_read = kick_state_q == EL_FT_KICK_READ;

  assign ar_request = search_read || kick_state_q == EL_FT_KICK_MOVE_READ;
  assign ar_block = search_read;
  assign ar_offset = search_read ? block_offset(
      node_bucket_q[read_node_q]
  ) : slot_offset(
      source_slot
  );
  assign ar_len = search_read ? 8'd0 : 8'd3;
  assign aw_request = kick_state_q == EL_FT_KICK_MOVE_SLOT || kick_state_q == EL_FT_KICK_MOVE_SIG
                      || kick_state_q == EL_FT_KICK_CLEAN;
  assign aw_block = kick_state_q != EL_FT_KICK_MOVE_SLOT;
  assign aw_offset = (kick_state_q == EL_FT_KICK_MOVE_SLOT) ? slot_offset(
      target_slot
  ) : block_offset(
      node_bucket_q[move_node_q]
  );
  assign aw_len = (kick_state_q == EL_FT_KICK_MOVE_SLOT) ? 8'd3 : 8'd0;
  assign aw_desc = desc;
  assign aw_bucket = node_bucket_q[move_node_q];

  assign beat_block = kick_state_q == EL_FT_KICK_READ_WAIT;
  assign beat_root = kick_state_q == EL_FT_KICK_READ_WAIT && read_root;
  assign beat_block_index = read_node_q;
  assign beat_slot_index = move_beat_q;

  // a bucket is locked when its victim is probed and kept while it is a node
  assign lock_query_bucket = try_bucket;
  assign lost_query_slot = try_slot;
  assign lock_set_valid = kick_state_q == EL_FT_KICK_PICK && try_usable && !abort_q;
  assign lock_set_index = new_node;
  assign lock_set_bucket = try_bucket;
  assign lock_clear_valid = kick_state_q == EL_FT_KICK_PROBE_WAIT && probe_answer && probe_hit;
  assign lock_clear_index = new_node;
  assign lock_clear_all = kick_state_q == EL_FT_KICK_FINISH;

  assign probe_request = kick_state_q == EL_FT_KICK_PROBE;
  assign probe_fp = try_fp;
  assign probe_slot = try_slot;

  assign finish_valid = kick_state_q == EL_FT_KICK_FINISH;
  assign finish_found = kick_found_q;
  assign finish_blocked = kick_blocked_q && !abort_q;
  assign finish_aborted = abort_q && !kick_found_q && !collide_q;
  assign finish_collided = collide_q;
  assign finish_slot = finish_slot_q;
  assign move_done = kick_state_q == EL_FT_KICK_MOVE_ACK && writes_done && !writes_error;
  assign move_slot = target_slot;
  assign busy = kick_state_q != EL_FT_KICK_IDLE;
  assign searching = search_state;
  assign kick_op = kick_op_q;

endmodule
