// ============================================================================
// el_dfa_ctx.v : one engine context with its transition set
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa_ctx (
    input wire clk,
    input wire rst_n,

    // job start
    input wire                         start_valid,
    input wire [         EL_JOB_W-1:0] start_job,
    input wire [    EL_DFA_MODE_W-1:0] start_mode,
    input wire [    EL_IMG_ADDR_W-1:0] start_state,
    input wire [EL_DFA_HDR_ROWS_W-1:0] start_rows,

    // status and finish
    output wire [EL_DFA_PHASE_W-1:0] phase,
    output wire [      EL_JOB_W-1:0] job,
    output wire [ EL_IMG_ADDR_W-1:0] state,
    output wire                      idle_fetch,
    input  wire                      finish,

    // request register
    output wire                     req_valid,
    output wire [EL_DFA_KIND_W-1:0] req_kind,
    output wire [EL_IMG_ADDR_W-1:0] req_addr,
    output wire                     req_hit,
    input  wire                     req_take,
    input  wire                     ret_valid,
    input  wire [EL_DFA_KIND_W-1:0] ret_kind,
    input  wire [EL_IMG_ADDR_W-1:0] ret_addr,

    // request made in the response stage
    output wire                     fresh_valid,
    output wire [EL_DFA_KIND_W-1:0] fresh_kind,
    output wire [EL_IMG_ADDR_W-1:0] fresh_addr,
    output wire                     fresh_hit,
    input  wire                     fresh_direct,

    // match-list credit
    output wire credit_req,
    input  wire credit_grant,

    // response stage
    input wire                                       d_valid,
    input wire [                  EL_DFA_KIND_W-1:0] d_kind,
    input wire [                  EL_IMG_ADDR_W-1:0] d_addr,
    input wire [                  EL_IMG_WORD_W-1:0] d_data,
    input wire [EL_IMG_WORD_PAIRS*EL_IMG_PAIR_W-1:0] d_pairs,
    input wire [              EL_IMG_WORD_PAIRS-1:0] d_mask,
    input wire [             EL_IMG_SET_ENTRIES-1:0] patch_en,
    input wire [                   EL_IMG_SET_W-1:0] patch_data,

    // record progress for the response stage
    output wire [EL_IMG_PAIR_COUNT_W-1:0] left,
    output wire [     EL_DFA_MINFO_W-1:0] minfo,
    output wire                           identity_valid,
    output wire [      EL_IMG_ADDR_W-1:0] identity,
    output wire                           held_accept,
    output wire [      EL_IMG_ADDR_W-1:0] held_match,
    input  wire                           d_skip,
    input  wire [EL_IMG_FULL_BLOCK_W-1:0] d_block,

    // root store read of the head byte's start index
    output wire                          root_want,
    output wire                          root_urgent,
    output wire [EL_DFA_ROOT_ADDR_W-1:0] root_addr,
    output wire [ EL_DFA_ROOT_SEL_W-1:0] root_sel,
    input  wire                          root_grant,
    input  wire                          root_ret_valid,
    input  wire [    EL_IMG_INDEX_W-1:0] root_ret_index,

    // payload fetch
    output wire                     fetch_valid,
    output wire [EL_DFA_FREQ_W-1:0] fetch_req,
    input  wire                     fetch_take,
    input  wire                     rsp_valid,
    input  wire                     rsp_slot,
    input  wire                     rsp_skip,
    input  wire [    EL_WORD_W-1:0] rsp_data,
    input  wire [    EL_CELL_W-1:0] rsp_next
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam [EL_IMG_PAIR_COUNT_W-1:0] INLINE_PAIRS = EL_IMG_ENT_INLINE_PAIRS[EL_IMG_PAIR_COUNT_W-1:0];
  localparam [EL_IMG_PAIR_COUNT_W-1:0] WORD_PAIRS = EL_IMG_WORD_PAIRS[EL_IMG_PAIR_COUNT_W-1:0];
  localparam [EL_IMG_PAIR_COUNT_W-1:0] FULL_ENTRIES = EL_IMG_FULL_WORD_ENTRIES[EL_IMG_PAIR_COUNT_W-1:0];
  localparam [EL_IMG_PAIR_COUNT_W-1:0] ALL_PAIRS = EL_IMG_PAIRS_MAX[EL_IMG_PAIR_COUNT_W-1:0];
  localparam [EL_LEN_W-1:0] LEN_ONE = 1;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [EL_DFA_PHASE_W-1:0] ctx_phase;
  reg [EL_DFA_NEED_W-1:0] ctx_need;
  reg [EL_JOB_W-1:0] ctx_job;
  reg [EL_DFA_HDR_ROWS_W-1:0] ctx_rows;
  reg [EL_IMG_ADDR_W-1:0] ctx_state;
  reg ctx_ident_valid;
  reg [EL_IMG_ADDR_W-1:0] ctx_ident;
  reg [EL_IMG_PAIR_COUNT_W-1:0] ctx_left;
  reg ctx_accept;
  reg [EL_IMG_ADDR_W-1:0] ctx_match_ptr;
  reg [31:0] ctx_match_soff;
  reg [31:0] ctx_soff_next;
  reg [EL_LEN_W-1:0] ctx_remaining;
  reg [EL_LEN_W-1:0] ctx_pos;
  reg ctx_settle;
  reg [EL_IMG_SET_W-1:0] ctx_set;
  reg [EL_IMG_SET_ENTRIES-1:0] ctx_flag;

  // Start index of the head byte from the root store
  reg ctx_root_ok;
  reg ctx_root_pend;
  reg ctx_root_live;
  reg [EL_IMG_INDEX_W-1:0] ctx_root_index;

  reg ctx_req_valid;
  reg [EL_DFA_KIND_W-1:0] ctx_req_kind;
  reg [EL_IMG_ADDR_W-1:0] ctx_req_addr;
  reg ctx_req_hit;

  // Header of the entry word last read, named by ctx_state
  reg ctx_held_valid;
  reg ctx_held_accept;
  reg [EL_IMG_ADDR_W-1:0] ctx_held_match;

  reg pf_valid;
  reg [EL_IMG_CHAR_W-1:0] pf_byte;
  reg [EL_IMG_INDEX_W-1:0] pf_index;
  reg pf_flag;
  reg [EL_DFA_ROW_W-1:0] pf_row[0:3];

  reg [EL_DFA_FWORD_W-1:0] fetch_next_word;
  reg [EL_DFA_FWORD_W-1:0] fetch_last_word;
  reg fetch_active;
  reg [EL_CELL_W-1:0] fetch_cell;
  reg [EL_DFA_CELL_NUM_W-1:0] fetch_cell_num;
  reg fetch_next_known;
  reg [EL_CELL_W-1:0] fetch_cell_next;
  reg [1:0] fetch_outstanding;
  reg [1:0] slot_valid;
  reg [1:0] slot_pending;
  reg [EL_WORD_W-1:0] slot_data[0:1];

  // ==========================================================================
  // Job fields
  // ==========================================================================
  wire [EL_OFF_W-1:0] start_off = start_job[EL_JOB_OFF_LSB+:EL_OFF_W];
  wire [EL_LEN_W-1:0] start_len = start_job[EL_JOB_LEN_LSB+:EL_LEN_W];
  // Only the word index of the last byte is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_LEN_W-1:0] start_end = {1'b0, start_off} + start_len - LEN_ONE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EL_DFA_FWORD_W-1:0] start_first_word = start_off[EL_OFF_W-1:5];
  wire [EL_DFA_FWORD_W-1:0] start_last_word = start_end[EL_OFF_W-1:5];

  // ==========================================================================
  // Head byte lookup
  // ==========================================================================
  wire head_slot = ctx_pos[5];
  wire head_avail = (ctx_remaining != {EL_LEN_W{1'b0}}) && slot_valid[head_slot];
  wire [   EL_IMG_CHAR_W-1:0] head_byte = slot_data[head_slot][ctx_pos[4:0]*EL_IMG_CHAR_W+:EL_IMG_CHAR_W];
  wire [EL_IMG_INDEX_W-1:0] head_index = ctx_set[head_byte*EL_IMG_INDEX_W+:EL_IMG_INDEX_W];
  wire head_flag = ctx_flag[head_byte];
  wire [    EL_DFA_ROW_W-1:0] head_row =
      ctx_rows[head_byte[EL_IMG_GROUP_LSB+:EL_IMG_GROUP_W]*EL_DFA_ROW_W+:EL_DFA_ROW_W];

  // ==========================================================================
  // Bypass of the arriving pairs into the next lookup
  // ==========================================================================
  reg bypass_hit;
  reg [EL_IMG_INDEX_W-1:0] bypass_hit_index;
  integer bypass_pair;

  always @(*) begin
    bypass_hit       = 1'b0;
    bypass_hit_index = {EL_IMG_INDEX_W{1'b0}};
    for (bypass_pair = 0; bypass_pair < EL_IMG_WORD_PAIRS; bypass_pair = bypass_pair + 1) begin
      if (d_mask[bypass_pair] &&
          (d_pairs[bypass_pair*EL_IMG_PAIR_W+EL_IMG_PAIR_CHAR_LSB+:EL_IMG_CHAR_W] == pf_byte)) begin
        bypass_hit = 1'b1;
        bypass_hit_index = bypass_hit_index |
            d_pairs[bypass_pair*EL_IMG_PAIR_W+EL_IMG_PAIR_INDEX_LSB+:EL_IMG_INDEX_W];
      end
    end
  end

  // The last word of a full record holds the next byte's entry when the
  // byte falls in its block
  wire bypass_full = d_valid && (d_kind == EL_DFA_KIND_FULL) &&
      (pf_byte[EL_IMG_CHAR_W-1:EL_IMG_CHAR_W-EL_IMG_FULL_BLOCK_W] == d_block);
  wire [EL_IMG_INDEX_W-1:0] bypass_full_index =
      d_data[pf_byte[EL_IMG_CHAR_W-EL_IMG_FULL_BLOCK_W-1:0]*EL_IMG_INDEX_W+:EL_IMG_INDEX_W];

  // A ROOT entry returns every set entry to the start row before its pairs
  wire d_root_reset = d_valid && (d_kind == EL_DFA_KIND_ENTRY) && d_data[EL_IMG_ENT_ROOT] && !d_skip;
  wire bypass_root = !bypass_hit && !bypass_full && (d_root_reset || pf_flag);
  wire bypass_blocked = bypass_root && !ctx_root_ok;
  wire [EL_IMG_INDEX_W-1:0] bypass_index =
      bypass_full ? bypass_full_index :
      bypass_hit ? bypass_hit_index : (bypass_root ? ctx_root_index : pf_index);
  wire [EL_IMG_ADDR_W-1:0] bypass_addr = {pf_row[bypass_index[7:6]], bypass_index[5:0]};
  wire side_blocked = pf_flag && !ctx_root_ok;
  wire [EL_IMG_INDEX_W-1:0] side_index = pf_flag ? ctx_root_index : pf_index;
  wire [EL_IMG_ADDR_W-1:0] side_addr = {pf_row[side_index[7:6]], side_index[5:0]};

  // ==========================================================================
  // Held entry word
  // ==========================================================================
  // A lookup that names the entry word just read by this context enters the
  // same state again, so it reuses the held header instead of a bank read.
  // An entry in the response stage is newer than ctx_state.
  wire d_entry = d_valid && (d_kind == EL_DFA_KIND_ENTRY);
  wire held_now_valid = d_entry || ctx_held_valid;
  wire [EL_IMG_ADDR_W-1:0] held_now_addr = d_entry ? d_addr : ctx_state;
  wire bypass_hit_held = held_now_valid && (bypass_addr == held_now_addr);
  wire side_hit_held = ctx_held_valid && (side_addr == ctx_state);

  // ==========================================================================
  // Response decode
  // ==========================================================================
  wire [EL_IMG_PAIR_COUNT_W-1:0] d_pairs_count = d_data[EL_IMG_ENT_PAIRS_LSB+:EL_IMG_ENT_PAIRS_W];
  wire d_accept = d_data[EL_IMG_ENT_ACCEPT];
  wire d_full = d_data[EL_IMG_ENT_FULL];
  wire [EL_IMG_ADDR_W-1:0] d_match_ptr = d_data[EL_IMG_ENT_MATCH_PTR_LSB+:EL_IMG_ENT_MATCH_PTR_W];
  wire [EL_IMG_ADDR_W-1:0] d_more_ptr = d_data[EL_IMG_ENT_MORE_PTR_LSB+:EL_IMG_ENT_MORE_PTR_W];
  wire [EL_IMG_ADDR_W-1:0] d_resume_ptr = d_data[EL_IMG_ENT_RESUME_PTR_LSB+:EL_IMG_ENT_RESUME_PTR_W];
  wire [EL_IMG_PAIR_COUNT_W-1:0] d_resume_count = d_data[EL_IMG_ENT_RESUME_LSB+:EL_IMG_ENT_RESUME_W];
  wire [EL_IMG_ADDR_W-1:0] d_addr_next = d_addr + 1'b1;

  reg d_match_last;
  integer match_entry;
  always @(*) begin
    d_match_last = 1'b0;
    for (
        match_entry = 0; match_entry < EL_IMG_MATCH_WORD_ENTRIES; match_entry = match_entry + 1
    ) begin
      d_match_last = d_match_last | d_data[match_entry*EL_IMG_MATCH_W+EL_IMG_MATCH_LAST];
    end
  end

  // ==========================================================================
  // Next step after a response
  // ==========================================================================
  // step_lookup: the record is complete and the next byte may be looked up
  reg                     step_fresh;
  reg [EL_DFA_KIND_W-1:0] step_kind;
  reg [EL_IMG_ADDR_W-1:0] step_addr;
  reg                     step_lookup;
  reg                     step_side;
  reg                     step_match;

  always @(*) begin
    step_fresh  = 1'b0;
    step_kind   = EL_DFA_KIND_ENTRY;
    step_addr   = d_addr_next;
    step_lookup = 1'b0;
    step_side   = 1'b0;
    step_match  = 1'b0;
    case (d_kind)
      EL_DFA_KIND_ENTRY: begin
        if (((d_pairs_count > INLINE_PAIRS) || d_full) && !d_skip) begin
          step_fresh = 1'b1;
          step_kind  = d_full ? EL_DFA_KIND_FULL : EL_DFA_KIND_MORE;
          step_addr  = d_more_ptr;
        end else if (d_accept) begin
          step_match = 1'b1;
        end else begin
          step_lookup = 1'b1;
        end
      end
      EL_DFA_KIND_MORE: begin
        if (ctx_left > WORD_PAIRS) begin
          step_fresh = 1'b1;
          step_kind  = EL_DFA_KIND_MORE;
        end else if (ctx_accept) begin
          step_match = 1'b1;
        end else begin
          step_lookup = 1'b1;
        end
      end
      EL_DFA_KIND_FULL: begin
        if (ctx_left > FULL_ENTRIES) begin
          step_fresh = 1'b1;
          step_kind  = EL_DFA_KIND_FULL;
        end else if (ctx_accept) begin
          step_match = 1'b1;
        end else begin
          step_lookup = 1'b1;
        end
      end
      EL_DFA_KIND_MATCH: begin
        if (d_match_last) begin
          step_lookup = 1'b1;
        end else begin
          step_match = 1'b1;
        end
      end
      EL_DFA_KIND_RESENTRY: begin
        if (d_resume_count != {EL_IMG_PAIR_COUNT_W{1'b0}}) begin
          step_fresh = 1'b1;
          step_kind  = EL_DFA_KIND_RESLIST;
          step_addr  = d_resume_ptr;
        end else begin
          step_side = 1'b1;
        end
      end
      default: begin
        if (ctx_left > WORD_PAIRS) begin
          step_fresh = 1'b1;
          step_kind  = EL_DFA_KIND_RESLIST;
        end else begin
          step_side = 1'b1;
        end
      end
    endcase
  end

  // A finished record looks up the next byte at once when it is buffered
  wire lookup_end = d_valid && step_lookup && (ctx_remaining == {EL_LEN_W{1'b0}});
  wire lookup_bypass = d_valid && step_lookup && !lookup_end && pf_valid && !bypass_blocked;
  wire lookup_wait = d_valid && ((step_lookup && !lookup_end && !(pf_valid && !bypass_blocked)) || step_side);
  wire lookup_side = (ctx_need == EL_DFA_NEED_LOOKUP) && !ctx_settle && pf_valid && !side_blocked && !d_valid;
  wire side_end = (ctx_need == EL_DFA_NEED_LOOKUP) && !ctx_settle &&
      (ctx_remaining == {EL_LEN_W{1'b0}}) && !d_valid;
  wire lookup_any = lookup_bypass || lookup_side;
  wire match_issue = (ctx_need == EL_DFA_NEED_MATCH) && credit_grant;

  assign fresh_valid = d_valid && (step_fresh || lookup_bypass);
  assign fresh_kind  = lookup_bypass ? EL_DFA_KIND_ENTRY : step_kind;
  assign fresh_addr  = lookup_bypass ? bypass_addr : step_addr;
  assign fresh_hit   = lookup_bypass && bypass_hit_held;

  // ==========================================================================
  // Context control
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_phase       <= EL_DFA_PHASE_FREE;
      ctx_need        <= EL_DFA_NEED_NONE;
      ctx_req_valid   <= 1'b0;
      ctx_settle      <= 1'b0;
      ctx_left        <= {EL_IMG_PAIR_COUNT_W{1'b0}};
      ctx_accept      <= 1'b0;
      ctx_remaining   <= {EL_LEN_W{1'b0}};
      ctx_ident_valid <= 1'b0;
      ctx_held_valid  <= 1'b0;
    end else begin
      ctx_settle <= start_valid || d_valid || lookup_any;

      // state identity for self-loop skipping
      if (start_valid) begin
        ctx_ident_valid <= (start_mode == EL_DFA_MODE_ROOT);
      end else if (d_valid && ((d_kind == EL_DFA_KIND_ENTRY) || (d_kind == EL_DFA_KIND_RESENTRY))) begin
        ctx_ident_valid <= 1'b1;
      end

      // held entry word, dropped at every job start
      if (start_valid) begin
        ctx_held_valid <= 1'b0;
      end else if (d_valid && ((d_kind == EL_DFA_KIND_ENTRY) || (d_kind == EL_DFA_KIND_RESENTRY))) begin
        ctx_held_valid <= 1'b1;
      end

      // request register
      if ((start_valid && (start_mode == EL_DFA_MODE_RESUME)) || ret_valid ||
          (fresh_valid && !fresh_direct) || lookup_side || match_issue) begin
        ctx_req_valid <= 1'b1;
      end else if (req_take) begin
        ctx_req_valid <= 1'b0;
      end

      // job start
      if (start_valid) begin
        ctx_phase     <= (start_mode == EL_DFA_MODE_RESUME) ? EL_DFA_PHASE_LOAD : EL_DFA_PHASE_SCAN;
        ctx_need      <= (start_mode == EL_DFA_MODE_RESUME) ? EL_DFA_NEED_NONE : EL_DFA_NEED_LOOKUP;
        ctx_accept    <= 1'b0;
        ctx_remaining <= start_len;
      end else if (finish) begin
        ctx_phase <= EL_DFA_PHASE_FREE;
      end else begin
        if (d_valid) begin
          case (d_kind)
            EL_DFA_KIND_ENTRY: begin
              ctx_accept <= d_accept;
              ctx_left   <= d_full ? ALL_PAIRS : d_pairs_count - INLINE_PAIRS;
            end
            EL_DFA_KIND_MORE, EL_DFA_KIND_RESLIST: begin
              ctx_left <= ctx_left - WORD_PAIRS;
            end
            EL_DFA_KIND_FULL: begin
              ctx_left <= ctx_left - FULL_ENTRIES;
            end
            EL_DFA_KIND_RESENTRY: begin
              ctx_left <= d_resume_count;
            end
            default: begin
              ctx_accept <= 1'b0;
            end
          endcase
          if (step_side) begin
            ctx_phase <= EL_DFA_PHASE_SCAN;
          end
        end

        if (lookup_end || side_end) begin
          ctx_phase <= EL_DFA_PHASE_DONE;
          ctx_need  <= EL_DFA_NEED_NONE;
        end else if (lookup_wait) begin
          ctx_need <= EL_DFA_NEED_LOOKUP;
        end else if (d_valid && step_match) begin
          ctx_need <= EL_DFA_NEED_MATCH;
        end else if (lookup_side || match_issue) begin
          ctx_need <= EL_DFA_NEED_NONE;
        end

        if (lookup_any) begin
          ctx_remaining <= ctx_remaining - LEN_ONE;
        end
      end
    end
  end

  // ==========================================================================
  // Request data
  // ==========================================================================
  always @(posedge clk) begin
    if (start_valid && (start_mode == EL_DFA_MODE_RESUME)) begin
      ctx_req_kind <= EL_DFA_KIND_RESENTRY;
      ctx_req_addr <= start_state;
      ctx_req_hit  <= 1'b0;
    end else if (ret_valid) begin
      ctx_req_kind <= ret_kind;
      ctx_req_addr <= ret_addr;
      ctx_req_hit  <= 1'b0;
    end else if (fresh_valid && !fresh_direct) begin
      ctx_req_kind <= fresh_kind;
      ctx_req_addr <= fresh_addr;
      ctx_req_hit  <= fresh_hit;
    end else if (lookup_side) begin
      ctx_req_kind <= EL_DFA_KIND_ENTRY;
      ctx_req_addr <= side_addr;
      ctx_req_hit  <= side_hit_held;
    end else if (match_issue) begin
      ctx_req_kind <= EL_DFA_KIND_MATCH;
      ctx_req_addr <= ctx_match_ptr;
      ctx_req_hit  <= 1'b0;
    end
  end

  // ==========================================================================
  // Job data
  // ==========================================================================
  always @(posedge clk) begin
    if (start_valid) begin
      ctx_job       <= start_job;
      ctx_rows      <= start_rows;
      ctx_state     <= start_state;
      ctx_ident     <= start_state;
      ctx_soff_next <= start_job[EL_JOB_SOFF_LSB+:32];
      ctx_pos       <= {1'b0, start_off};
    end else begin
      if (d_valid && (d_kind == EL_DFA_KIND_ENTRY)) begin
        ctx_state <= d_addr;
      end
      if (d_valid && ((d_kind == EL_DFA_KIND_ENTRY) || (d_kind == EL_DFA_KIND_RESENTRY))) begin
        ctx_ident <= d_resume_ptr;
      end
      if (d_valid && ((d_kind == EL_DFA_KIND_ENTRY) || (d_kind == EL_DFA_KIND_RESENTRY))) begin
        ctx_held_accept <= d_accept;
        ctx_held_match  <= d_match_ptr;
      end
      if (d_valid && (d_kind == EL_DFA_KIND_ENTRY)) begin
        ctx_match_ptr <= d_match_ptr;
      end else if (d_valid && (d_kind == EL_DFA_KIND_MATCH)) begin
        ctx_match_ptr <= d_addr_next;
      end
      if (lookup_any) begin
        ctx_pos        <= ctx_pos + LEN_ONE;
        ctx_soff_next  <= ctx_soff_next + 32'd1;
        ctx_match_soff <= ctx_soff_next;
      end
    end
  end

  // ==========================================================================
  // Transition set
  // ==========================================================================
  integer set_entry;
  always @(posedge clk) begin
    if (d_valid) begin
      for (set_entry = 0; set_entry < EL_IMG_SET_ENTRIES; set_entry = set_entry + 1) begin
        if (patch_en[set_entry]) begin
          ctx_set[set_entry*EL_IMG_INDEX_W+:EL_IMG_INDEX_W] <=
              patch_data[set_entry*EL_IMG_INDEX_W+:EL_IMG_INDEX_W];
        end
      end
    end
  end

  // Every start other than the live set begins in the start state
  always @(posedge clk) begin
    if (start_valid && (start_mode != EL_DFA_MODE_LIVE)) begin
      ctx_flag <= {EL_IMG_SET_ENTRIES{1'b1}};
    end else if (d_valid) begin
      ctx_flag <= (d_root_reset ? {EL_IMG_SET_ENTRIES{1'b1}} : ctx_flag) & ~patch_en;
    end
  end

  // ==========================================================================
  // Start index of the head byte
  // ==========================================================================
  // A read granted in the cycle the head byte is consumed, or returning in
  // that cycle, belongs to the old byte and is dropped.
  assign root_want = (ctx_phase != EL_DFA_PHASE_FREE) && head_avail && !ctx_root_ok &&
      !ctx_root_pend && !start_valid;
  assign root_urgent = root_want && (ctx_need == EL_DFA_NEED_LOOKUP);
  assign root_addr = {
    ctx_job[EL_JOB_GEN_LSB+:EL_GEN_W],
    ctx_job[EL_JOB_DFA_LSB+:EL_DFA_IDX_W],
    head_byte[EL_IMG_CHAR_W-1:EL_DFA_ROOT_SEL_W]
  };
  assign root_sel = head_byte[EL_DFA_ROOT_SEL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_root_ok   <= 1'b0;
      ctx_root_pend <= 1'b0;
      ctx_root_live <= 1'b0;
    end else begin
      ctx_root_pend <= root_grant;
      ctx_root_live <= root_grant && !lookup_any;
      if (start_valid || lookup_any) begin
        ctx_root_ok <= 1'b0;
      end else if (root_ret_valid && ctx_root_live) begin
        ctx_root_ok <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (root_ret_valid) begin
      ctx_root_index <= root_ret_index;
    end
  end

  // ==========================================================================
  // Next-byte prefetch
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_valid <= 1'b0;
    end else begin
      pf_valid <= head_avail && !lookup_any;
    end
  end

  always @(posedge clk) begin
    pf_byte   <= head_byte;
    pf_index  <= head_index;
    pf_flag   <= head_flag;
    pf_row[0] <= head_row;
    pf_row[1] <= head_row + 8'd1;
    pf_row[2] <= head_row + 8'd2;
    pf_row[3] <= head_row + 8'd3;
  end

  // ==========================================================================
  // Payload fetch
  // ==========================================================================
  wire fetch_run = (ctx_phase == EL_DFA_PHASE_LOAD) || (ctx_phase == EL_DFA_PHASE_SCAN);
  wire [EL_DFA_CELL_NUM_W-1:0] fetch_target = fetch_next_word[EL_DFA_FWORD_W-1:1];
  wire fetch_in_cell = (fetch_target == fetch_cell_num);
  wire fetch_slot = fetch_next_word[0];
  wire fetch_word_req = fetch_run && fetch_active && fetch_in_cell &&
      !slot_valid[fetch_slot] && !slot_pending[fetch_slot];
  wire fetch_skip_req = fetch_run && fetch_active && !fetch_in_cell && !fetch_next_known &&
      (fetch_outstanding == 2'd0);
  wire fetch_advance = fetch_run && fetch_active && !fetch_in_cell && fetch_next_known &&
      (fetch_outstanding == 2'd0);
  wire consume_last = (ctx_pos[4:0] == 5'd31) || (ctx_remaining == LEN_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active      <= 1'b0;
      fetch_next_known  <= 1'b0;
      fetch_outstanding <= 2'd0;
      slot_valid        <= 2'b00;
      slot_pending      <= 2'b00;
    end else if (start_valid) begin
      fetch_active     <= (start_len != {EL_LEN_W{1'b0}});
      fetch_next_known <= 1'b0;
      slot_valid       <= 2'b00;
      slot_pending     <= 2'b00;
    end else begin
      if (fetch_take && !fetch_skip_req && (fetch_next_word == fetch_last_word)) begin
        fetch_active <= 1'b0;
      end

      if (fetch_advance) begin
        fetch_next_known <= 1'b0;
      end else if (rsp_valid) begin
        fetch_next_known <= 1'b1;
      end

      fetch_outstanding <= fetch_outstanding + {1'b0, fetch_take} - {1'b0, rsp_valid};

      if (fetch_take && !fetch_skip_req) begin
        slot_pending[fetch_slot] <= 1'b1;
      end
      if (rsp_valid && !rsp_skip) begin
        slot_pending[rsp_slot] <= 1'b0;
        slot_valid[rsp_slot]   <= 1'b1;
      end
      if (lookup_any && consume_last) begin
        slot_valid[head_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_valid) begin
      fetch_next_word <= start_first_word;
      fetch_last_word <= start_last_word;
      fetch_cell      <= start_job[EL_JOB_PKT_LSB+:EL_PKT_ID_W];
      fetch_cell_num  <= {EL_DFA_CELL_NUM_W{1'b0}};
    end else begin
      if (fetch_take && !fetch_skip_req) begin
        fetch_next_word <= fetch_next_word + 1'b1;
      end
      if (fetch_advance) begin
        fetch_cell     <= fetch_cell_next;
        fetch_cell_num <= fetch_cell_num + 1'b1;
      end
    end
    if (rsp_valid) begin
      fetch_cell_next <= rsp_next;
    end
    if (rsp_valid && !rsp_skip) begin
      slot_data[rsp_slot] <= rsp_data;
    end
  end

  assign fetch_valid                                = fetch_word_req || fetch_skip_req;
  assign fetch_req[EL_DFA_FREQ_CELL_LSB+:EL_CELL_W] = fetch_cell;
  assign fetch_req[EL_DFA_FREQ_WORD]                = fetch_skip_req ? 1'b0 : fetch_slot;
  assign fetch_req[EL_DFA_FREQ_SLOT]                = fetch_slot;
  assign fetch_req[EL_DFA_FREQ_SKIP]                = fetch_skip_req;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign phase                                      = ctx_phase;
  assign job                                        = ctx_job;
  assign state                                      = ctx_state;
  assign idle_fetch                                 = (fetch_outstanding == 2'd0);
  assign req_valid                                  = ctx_req_valid;
  assign req_kind                                   = ctx_req_kind;
  assign req_addr                                   = ctx_req_addr;
  assign req_hit                                    = ctx_req_hit;
  assign held_accept                                = ctx_held_accept;
  assign held_match                                 = ctx_held_match;
  assign credit_req                                 = (ctx_need == EL_DFA_NEED_MATCH);
  assign left                                       = ctx_left;
  assign identity_valid                             = ctx_ident_valid;
  assign identity                                   = ctx_ident;

  assign minfo[EL_DFA_MINFO_PKT_LSB+:EL_PKT_ID_W]   = ctx_job[EL_JOB_PKT_LSB+:EL_PKT_ID_W];
  assign minfo[EL_DFA_MINFO_FLOW_LSB+:EL_FLOW_W]    = ctx_job[EL_JOB_FLOW_LSB+:EL_FLOW_W];
  assign minfo[EL_DFA_MINFO_DIR_LSB]                = ctx_job[EL_JOB_DIR_LSB];
  assign minfo[EL_DFA_MINFO_DFA_LSB+:EL_DFA_IDX_W]  = ctx_job[EL_JOB_DFA_LSB+:EL_DFA_IDX_W];
  assign minfo[EL_DFA_MINFO_GEN_LSB+:EL_GEN_W]      = ctx_job[EL_JOB_GEN_LSB+:EL_GEN_W];
  assign minfo[EL_DFA_MINFO_SOFF_LSB+:32]           = ctx_match_soff;

endmodule
