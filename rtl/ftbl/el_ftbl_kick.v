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
    output wire [ EL_FT_OP_W-1:0] kick_op,

    // outcome
    output wire                 finish_valid,
    output wire                 finish_found,
    output wire [EL_SLOT_W-1:0] finish_slot,
    output wire                 move_done,

    // DRAM requests under the insert's tag
    output wire                     ar_request,
    output wire [EL_AXI_ADDR_W-1:0] ar_addr,
    output wire [ EL_AXI_LEN_W-1:0] ar_len,
    input  wire                     ar_taken,
    output wire                     aw_request,
    output wire [EL_AXI_ADDR_W-1:0] aw_addr,
    output wire [ EL_AXI_LEN_W-1:0] aw_len,
    output wire [   EL_FT_WD_W-1:0] aw_desc,
    input  wire                     aw_taken,
    input  wire                     writes_done,

    // read data routed to the engine
    input  wire                     beat_valid,
    input  wire [EL_AXI_DATA_W-1:0] beat_data,
    output wire                     beat_block,
    output wire [              3:0] beat_block_index,
    output wire [              1:0] beat_slot_index,

    // path locks
    output wire                   lock_set_valid,
    output wire [            2:0] lock_set_index,
    output wire [EL_BUCKET_W-1:0] lock_set_bucket,
    output wire                   lock_clear_valid,
    output wire [            2:0] lock_clear_index,
    output wire                   lock_clear_all,
    output wire [EL_BUCKET_W-1:0] lock_query_bucket,
    input  wire                   lock_query_busy,

    // probe
    output wire                 probe_request,
    input  wire                 probe_taken,
    output wire [  EL_FP_W-1:0] probe_fp,
    output wire [EL_SLOT_W-1:0] probe_slot,
    input  wire                 probe_answer,
    input  wire                 probe_hit,

    input wire [EL_AXI_ADDR_W-1:0] cfg_sig_base,
    input wire [EL_AXI_ADDR_W-1:0] cfg_slot_base
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam integer BW = EL_BUCKET_W;
  localparam integer MOVES = EL_FT_KICK_MOVES;
  localparam [BW-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  localparam [BW-1:0] BUCKET_ONE = 1;

  localparam [3:0] KICK_IDLE = 4'd0;
  localparam [3:0] KICK_READ = 4'd1;
  localparam [3:0] KICK_READ_WAIT = 4'd2;
  localparam [3:0] KICK_PICK = 4'd3;
  localparam [3:0] KICK_PROBE = 4'd4;
  localparam [3:0] KICK_PROBE_WAIT = 4'd5;
  localparam [3:0] KICK_MOVE_READ = 4'd6;
  localparam [3:0] KICK_MOVE_WAIT = 4'd7;
  localparam [3:0] KICK_MOVE_SLOT = 4'd8;
  localparam [3:0] KICK_MOVE_SIG = 4'd9;
  localparam [3:0] KICK_MOVE_ACK = 4'd10;
  localparam [3:0] KICK_DONE = 4'd11;
  localparam [3:0] KICK_FAIL = 4'd12;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [3:0] kick_state_q;
  reg [EL_FT_OP_W-1:0] kick_op_q;
  reg [3:0] kick_steps_q;
  reg [3:0] kick_move_q;
  reg [1:0] kick_beat_q;
  reg [1:0] kick_try_q;
  reg [2:0] kick_tries_q;
  reg [1:0] kick_free_q;
  reg [63:0] kick_word_q[0:3];
  reg [BW-1:0] kick_path_q[0:MOVES];
  reg [1:0] kick_entry_q[0:MOVES-1];
  reg [63:0] kick_moved_q[0:MOVES-1];
  reg [15:0] kick_random_q;
  reg kick_other_q;
  reg [BW-1:0] kick_second_q;

  wire [BW-1:0] kick_current = kick_path_q[kick_steps_q];

  // ==========================================================================
  // Candidate victim
  // ==========================================================================
  wire [1:0] try_entry = kick_try_q + kick_tries_q[1:0];
  wire [63:0] try_word = kick_word_q[try_entry];
  wire [EL_FP_W-1:0] try_fp = try_word[EL_SIGE_FP_LSB+:EL_FP_W];
  wire [BW-1:0] try_step_raw = (try_fp[22:0] ^ try_fp[46:24]) & BUCKET_MASK;
  wire [BW-1:0] try_step = (try_step_raw == {BW{1'b0}}) ? BUCKET_ONE : try_step_raw;
  wire [BW-1:0] try_bucket = kick_current ^ try_step;
  reg try_on_path;
  integer path_index;

  always @(*) begin
    try_on_path = 1'b0;
    for (path_index = 0; path_index <= MOVES; path_index = path_index + 1) begin
      if (path_index <= kick_steps_q && kick_path_q[path_index] == try_bucket) begin
        try_on_path = 1'b1;
      end
    end
  end

  wire try_usable = try_word[EL_SIGE_VALID] && !try_word[EL_SIGE_HELD] && !try_on_path
                    && !lock_query_busy;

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
  // Sequencer
  // ==========================================================================
  wire [3:0] last_move = kick_steps_q - 4'd1;

  // a first bucket without a usable victim hands the search to the other one
  wire       restart = kick_steps_q == 4'd0 && !kick_other_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_state_q  <= KICK_IDLE;
      kick_op_q     <= {EL_FT_OP_W{1'b0}};
      kick_steps_q  <= 4'd0;
      kick_move_q   <= 4'd0;
      kick_beat_q   <= 2'd0;
      kick_try_q    <= 2'd0;
      kick_tries_q  <= 3'd0;
      kick_free_q   <= 2'd0;
      kick_random_q <= 16'hACE1;
    end else begin
      kick_random_q <= {
        kick_random_q[14:0],
        kick_random_q[15] ^ kick_random_q[13] ^ kick_random_q[12] ^ kick_random_q[10]
      };
      case (kick_state_q)
        KICK_IDLE: begin
          if (start_valid) begin
            kick_op_q      <= start_op;
            kick_steps_q   <= 4'd0;
            kick_path_q[0] <= kick_random_q[0] ? start_bucket2 : start_bucket1;
            kick_second_q  <= kick_random_q[0] ? start_bucket1 : start_bucket2;
            kick_other_q   <= 1'b0;
            kick_state_q   <= KICK_READ;
          end
        end
        KICK_READ:      if (ar_taken) kick_state_q <= KICK_READ_WAIT;
        KICK_READ_WAIT: begin
          if (beat_valid) begin
            kick_word_q[0] <= beat_data[0+:64];
            kick_word_q[1] <= beat_data[64+:64];
            kick_word_q[2] <= beat_data[128+:64];
            kick_word_q[3] <= beat_data[192+:64];
            kick_try_q     <= kick_random_q[2:1];
            kick_tries_q   <= 3'd0;
            if (kick_steps_q != 4'd0 && beat_space) begin
              kick_free_q  <= beat_space_entry;
              kick_move_q  <= last_move;
              kick_state_q <= KICK_MOVE_READ;
            end else if (kick_steps_q == MOVES[3:0]) begin
              kick_state_q <= KICK_FAIL;
            end else begin
              kick_state_q <= KICK_PICK;
            end
          end
        end
        KICK_PICK: begin
          if (try_usable) begin
            kick_state_q <= KICK_PROBE;
          end else if (kick_tries_q == 3'd3) begin
            kick_state_q <= restart ? KICK_READ : KICK_FAIL;
            if (restart) begin
              kick_path_q[0] <= kick_second_q;
              kick_other_q   <= 1'b1;
            end
          end else begin
            kick_tries_q <= kick_tries_q + 3'd1;
          end
        end
        KICK_PROBE:     if (probe_taken) kick_state_q <= KICK_PROBE_WAIT;
        KICK_PROBE_WAIT: begin
          if (probe_answer) begin
            if (probe_hit) begin
              if (kick_tries_q == 3'd3) begin
                kick_state_q <= restart ? KICK_READ : KICK_FAIL;
                if (restart) begin
                  kick_path_q[0] <= kick_second_q;
                  kick_other_q   <= 1'b1;
                end
              end else begin
                kick_tries_q <= kick_tries_q + 3'd1;
                kick_state_q <= KICK_PICK;
              end
            end else begin
              kick_entry_q[kick_steps_q[2:0]] <= try_entry;
              kick_moved_q[kick_steps_q[2:0]] <= try_word;
              kick_path_q[kick_steps_q+4'd1]  <= try_bucket;
              kick_steps_q                    <= kick_steps_q + 4'd1;
              kick_state_q                    <= KICK_READ;
            end
          end
        end
        KICK_MOVE_READ: begin
          if (ar_taken) begin
            kick_beat_q  <= 2'd0;
            kick_state_q <= KICK_MOVE_WAIT;
          end
        end
        KICK_MOVE_WAIT: begin
          if (beat_valid) begin
            kick_beat_q <= kick_beat_q + 2'd1;
            if (kick_beat_q == 2'd3) begin
              kick_state_q <= KICK_MOVE_SLOT;
            end
          end
        end
        KICK_MOVE_SLOT: if (aw_taken) kick_state_q <= KICK_MOVE_SIG;
        KICK_MOVE_SIG:  if (aw_taken) kick_state_q <= KICK_MOVE_ACK;
        KICK_MOVE_ACK: begin
          if (writes_done) begin
            if (kick_move_q == 4'd0) begin
              kick_state_q <= KICK_DONE;
            end else begin
              kick_move_q  <= kick_move_q - 4'd1;
              kick_state_q <= KICK_MOVE_READ;
            end
          end
        end
        default:        kick_state_q <= KICK_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire [BW-1:0] move_source = kick_path_q[kick_move_q];
  wire [BW-1:0] move_target = kick_path_q[kick_move_q+4'd1];
  wire [1:0] move_entry = kick_entry_q[kick_move_q[2:0]];
  wire [   1:0] move_free = (kick_move_q == last_move) ? kick_free_q
                                                        : kick_entry_q[kick_move_q[2:0]+3'd1];
  wire [EL_SLOT_W-1:0] source_slot = {move_source, move_entry};
  wire [EL_SLOT_W-1:0] target_slot = {move_target, move_free};
  wire [EL_SLOT_W-1:0] try_slot = {kick_current, try_entry};

  function automatic [EL_AXI_ADDR_W-1:0] block_address(input [BW-1:0] bucket);
    block_address = cfg_sig_base + {{(EL_AXI_ADDR_W - BW - 5) {1'b0}}, bucket, 5'd0};
  endfunction

  function automatic [EL_AXI_ADDR_W-1:0] slot_address(input [EL_SLOT_W-1:0] slot);
    slot_address = cfg_slot_base + {{(EL_AXI_ADDR_W - EL_SLOT_W - 7) {1'b0}}, slot, 7'd0};
  endfunction

  reg [EL_FT_WD_W-1:0] desc;

  always @(*) begin
    desc = {EL_FT_WD_W{1'b0}};
    desc[EL_FT_WD_KICK_LSB] = 1'b1;
    if (kick_state_q == KICK_MOVE_SLOT) begin
      desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_KEY;
      desc[EL_FT_WD_LEN_LSB+:4]  = 4'd3;
    end else begin
      desc[EL_FT_WD_KIND_LSB+:2]   = EL_FT_WRITE_SIG;
      desc[EL_FT_WD_MODE_LSB+:2]   = EL_FT_SIG_SET;
      desc[EL_FT_WD_ENTRY_LSB+:2]  = move_free;
      desc[EL_FT_WD_OP_LSB+:4]     = kick_move_q + 4'd1;
      desc[EL_FT_WD_VALUE_LSB+:64] = kick_moved_q[kick_move_q[2:0]];
    end
  end

  assign ar_request = kick_state_q == KICK_READ || kick_state_q == KICK_MOVE_READ;
  assign ar_addr = (kick_state_q == KICK_READ) ? block_address(
      kick_current
  ) : slot_address(
      source_slot
  );
  assign ar_len = (kick_state_q == KICK_READ) ? 8'd0 : 8'd3;
  assign aw_request = kick_state_q == KICK_MOVE_SLOT || kick_state_q == KICK_MOVE_SIG;
  assign aw_addr = (kick_state_q == KICK_MOVE_SLOT) ? slot_address(
      target_slot
  ) : block_address(
      move_target
  );
  assign aw_len = (kick_state_q == KICK_MOVE_SLOT) ? 8'd3 : 8'd0;
  assign aw_desc = desc;

  assign beat_block = kick_state_q == KICK_READ_WAIT;
  assign beat_block_index = kick_steps_q;
  assign beat_slot_index = kick_beat_q;

  // the path bucket is locked when its victim is probed
  assign lock_query_bucket = try_bucket;
  assign lock_set_valid = kick_state_q == KICK_PICK && try_usable;
  assign lock_set_index = kick_steps_q[2:0];
  assign lock_set_bucket = try_bucket;
  assign lock_clear_valid = kick_state_q == KICK_PROBE_WAIT && probe_answer && probe_hit;
  assign lock_clear_index = kick_steps_q[2:0];
  assign lock_clear_all = kick_state_q == KICK_DONE || kick_state_q == KICK_FAIL;

  assign probe_request = kick_state_q == KICK_PROBE;
  assign probe_fp = try_fp;
  assign probe_slot = try_slot;

  assign finish_valid = kick_state_q == KICK_DONE || kick_state_q == KICK_FAIL;
  assign finish_found = kick_state_q == KICK_DONE;
  assign finish_slot = {kick_path_q[0], kick_entry_q[0]};
  assign move_done = kick_state_q == KICK_MOVE_ACK && writes_done;
  assign busy = kick_state_q != KICK_IDLE;
  assign kick_op = kick_op_q;

endmodule
