// ============================================================================
// el_dfa_sched.v : job window, issue and stream-state table
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa_sched #(
    parameter integer CONTEXTS = 4,
    parameter integer WINDOW   = EL_DFA_WINDOW,
    parameter integer TABLE    = EL_DFA_TABLE
) (
    input wire clk,
    input wire rst_n,

    // job port
    input  wire                job_valid,
    output wire                job_ready,
    input  wire [EL_JOB_W-1:0] job,

    // DFA headers
    input wire [EL_DFA_HDRS*EL_DFA_HDR_W-1:0] hdr,

    // contexts
    input  wire [CONTEXTS*EL_DFA_PHASE_W-1:0] ctx_phase,
    input  wire [      CONTEXTS*EL_JOB_W-1:0] ctx_job,
    input  wire [ CONTEXTS*EL_IMG_ADDR_W-1:0] ctx_state,
    output reg  [               CONTEXTS-1:0] start_valid,
    output reg  [               EL_JOB_W-1:0] start_job,
    output reg  [          EL_DFA_MODE_W-1:0] start_mode,
    output reg  [          EL_IMG_ADDR_W-1:0] start_state,
    output reg  [    EL_DFA_HDR_ROOT_LSB-1:0] start_hdr,
    output wire [               CONTEXTS-1:0] finish,

    // end and leave records
    input  wire                     rec_room,
    output wire                     rec_push,
    output wire [EL_IMG_WORD_W-1:0] rec_data,
    input  wire                     leave_done,
    input  wire [ EL_DFA_KEY_W-1:0] leave_key,

    output wire empty
);

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer TABLE_W = (TABLE > 1) ? $clog2(TABLE) : 1;
  localparam integer WINDOW_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam [EL_DFA_AGE_W-1:0] AGE_OLD = {EL_DFA_AGE_W{1'b1}};

  // ==========================================================================
  // Job window
  // ==========================================================================
  reg [WINDOW-1:0] win_valid;
  reg [EL_JOB_W-1:0] win_job[0:WINDOW-1];
  wire [EL_DFA_KEY_W-1:0] win_key[0:WINDOW-1];

  function automatic [EL_DFA_KEY_W-1:0] job_key;
    input [EL_JOB_W-1:0] value;
    begin
      job_key = {
        value[EL_JOB_DFA_LSB+:EL_DFA_IDX_W],
        value[EL_JOB_DIR_LSB],
        value[EL_JOB_FLOW_LSB+:EL_FLOW_W]
      };
    end
  endfunction

  genvar gen_index;
  generate
    for (gen_index = 0; gen_index < WINDOW; gen_index = gen_index + 1) begin : g_win_key
      assign win_key[gen_index] = job_key(win_job[gen_index]);
    end
  endgenerate

  // ==========================================================================
  // Context keys
  // ==========================================================================
  wire [CONTEXTS-1:0] ctx_busy;
  wire [CONTEXTS-1:0] ctx_free;
  wire [CONTEXTS-1:0] ctx_done;
  wire [EL_DFA_KEY_W-1:0] ctx_key[0:CONTEXTS-1];

  generate
    for (gen_index = 0; gen_index < CONTEXTS; gen_index = gen_index + 1) begin : g_ctx_key
      wire [EL_DFA_PHASE_W-1:0] key_phase = ctx_phase[gen_index*EL_DFA_PHASE_W+:EL_DFA_PHASE_W];
      assign ctx_busy[gen_index] = (key_phase != EL_DFA_PHASE_FREE);
      assign ctx_free[gen_index] = (key_phase == EL_DFA_PHASE_FREE);
      assign ctx_done[gen_index] = (key_phase == EL_DFA_PHASE_DONE);
      assign ctx_key[gen_index]  = job_key(ctx_job[gen_index*EL_JOB_W+:EL_JOB_W]);
    end
  endgenerate

  // ==========================================================================
  // Stream-state table
  // ==========================================================================
  reg     [        TABLE-1:0] tab_used;
  reg     [        TABLE-1:0] tab_live;
  reg     [        TABLE-1:0] tab_live_valid;
  reg     [EL_DFA_PEND_W-1:0] tab_pend       [ 0:TABLE-1];
  reg     [ EL_DFA_AGE_W-1:0] tab_age        [ 0:TABLE-1];
  reg     [ EL_DFA_KEY_W-1:0] tab_key        [ 0:TABLE-1];
  reg     [     EL_GEN_W-1:0] tab_gen        [ 0:TABLE-1];
  reg     [   EL_EPOCH_W-1:0] tab_epoch      [ 0:TABLE-1];
  reg     [EL_IMG_ADDR_W-1:0] tab_state      [ 0:TABLE-1];
  reg     [        CTX_W-1:0] tab_live_ctx   [ 0:TABLE-1];

  // ==========================================================================
  // Issue: oldest window job whose stream is idle
  // ==========================================================================
  reg     [       WINDOW-1:0] issue_eligible;
  reg     [        TABLE-1:0] issue_hit      [0:WINDOW-1];
  integer                     issue_row;
  integer                     issue_col;

  always @(*) begin
    for (issue_row = 0; issue_row < WINDOW; issue_row = issue_row + 1) begin
      issue_eligible[issue_row] = win_valid[issue_row];
      for (issue_col = 0; issue_col < WINDOW; issue_col = issue_col + 1) begin
        if ((issue_col < issue_row) && win_valid[issue_col] &&
            (win_key[issue_col] == win_key[issue_row])) begin
          issue_eligible[issue_row] = 1'b0;
        end
      end
      for (issue_col = 0; issue_col < CONTEXTS; issue_col = issue_col + 1) begin
        if (ctx_busy[issue_col] && (ctx_key[issue_col] == win_key[issue_row])) begin
          issue_eligible[issue_row] = 1'b0;
        end
      end
      for (issue_col = 0; issue_col < TABLE; issue_col = issue_col + 1) begin
        issue_hit[issue_row][issue_col] = tab_used[issue_col] &&
            (tab_key[issue_col] == win_key[issue_row]) &&
            (tab_gen[issue_col] == win_job[issue_row][EL_JOB_GEN_LSB+:EL_GEN_W]) &&
            (tab_epoch[issue_col] == win_job[issue_row][EL_JOB_EPOCH_LSB+:EL_EPOCH_W]);
      end
    end
  end

  reg                    issue_any;
  reg     [WINDOW_W-1:0] issue_slot;
  integer                issue_pick;

  always @(*) begin
    issue_any  = 1'b0;
    issue_slot = {WINDOW_W{1'b0}};
    for (issue_pick = WINDOW - 1; issue_pick >= 0; issue_pick = issue_pick - 1) begin
      if (issue_eligible[issue_pick]) begin
        issue_any  = 1'b1;
        issue_slot = issue_pick[WINDOW_W-1:0];
      end
    end
  end

  wire    [     EL_JOB_W-1:0] issue_job = win_job[issue_slot];
  wire    [        TABLE-1:0] issue_table = issue_hit[issue_slot];

  // Table entry of the issuing stream
  reg                         issue_use;
  reg                         issue_live_valid;
  reg     [        CTX_W-1:0] issue_live_ctx;
  reg     [EL_IMG_ADDR_W-1:0] issue_table_state;
  integer                     issue_entry;

  always @(*) begin
    issue_use         = 1'b0;
    issue_live_valid  = 1'b0;
    issue_live_ctx    = {CTX_W{1'b0}};
    issue_table_state = {EL_IMG_ADDR_W{1'b0}};
    for (issue_entry = 0; issue_entry < TABLE; issue_entry = issue_entry + 1) begin
      if (issue_table[issue_entry]) begin
        issue_use         = 1'b1;
        issue_live_valid  = tab_live_valid[issue_entry];
        issue_live_ctx    = tab_live_ctx[issue_entry];
        issue_table_state = tab_state[issue_entry];
      end
    end
  end

  // Context choice: the one holding the stream's live set when it is free
  reg                 issue_ctx_any;
  reg     [CTX_W-1:0] issue_ctx;
  integer             ctx_pick;

  always @(*) begin
    issue_ctx_any = 1'b0;
    issue_ctx     = {CTX_W{1'b0}};
    for (ctx_pick = CONTEXTS - 1; ctx_pick >= 0; ctx_pick = ctx_pick - 1) begin
      if (ctx_free[ctx_pick]) begin
        issue_ctx_any = 1'b1;
        issue_ctx     = ctx_pick[CTX_W-1:0];
      end
    end
    if (issue_use && issue_live_valid && ctx_free[issue_live_ctx]) begin
      issue_ctx = issue_live_ctx;
    end
  end

  wire issue_go = issue_any && issue_ctx_any;

  // Start mode and state
  wire issue_restart = issue_job[EL_JOB_RESTART_LSB];
  wire issue_svalid = issue_job[EL_JOB_SVALID_LSB];
  wire [$clog2(
EL_DFA_HDRS
)-1:0] issue_hdr_index = {
    issue_job[EL_JOB_GEN_LSB+:EL_GEN_W], issue_job[EL_JOB_DFA_LSB+:EL_DFA_IDX_W]
  };
  wire [EL_DFA_HDR_ROOT_LSB-1:0] issue_rows = hdr[issue_hdr_index*EL_DFA_HDR_W+:EL_DFA_HDR_ROOT_LSB];
  wire [EL_IMG_ADDR_W-1:0] issue_root_entry =
      hdr[issue_hdr_index*EL_DFA_HDR_W+EL_DFA_HDR_ENTRY_LSB+:EL_IMG_ADDR_W];

  reg [EL_DFA_MODE_W-1:0] issue_mode;
  reg [EL_IMG_ADDR_W-1:0] issue_state;

  always @(*) begin
    if (issue_restart) begin
      issue_mode  = EL_DFA_MODE_ROOT;
      issue_state = issue_root_entry;
    end else if (issue_use && issue_live_valid && (issue_live_ctx == issue_ctx)) begin
      issue_mode  = EL_DFA_MODE_LIVE;
      issue_state = issue_table_state;
    end else if (issue_use) begin
      issue_mode  = EL_DFA_MODE_RESUME;
      issue_state = issue_table_state;
    end else if (issue_svalid) begin
      issue_mode  = EL_DFA_MODE_RESUME;
      issue_state = issue_job[EL_JOB_STATE_LSB+:EL_IMG_ADDR_W];
    end else begin
      issue_mode  = EL_DFA_MODE_ROOT;
      issue_state = issue_root_entry;
    end
  end

  // ==========================================================================
  // Window update
  // ==========================================================================
  wire job_take = job_valid && !win_valid[WINDOW-1];
  reg [WINDOW-1:0] win_valid_next;
  reg [EL_JOB_W-1:0] win_job_next[0:WINDOW-1];
  reg win_placed;
  integer win_index;

  always @(*) begin
    for (win_index = 0; win_index < WINDOW; win_index = win_index + 1) begin
      if (issue_go && (win_index >= issue_slot) && (win_index < WINDOW - 1)) begin
        win_valid_next[win_index] = win_valid[win_index+1];
        win_job_next[win_index]   = win_job[win_index+1];
      end else if (issue_go && (win_index >= issue_slot)) begin
        win_valid_next[win_index] = 1'b0;
        win_job_next[win_index]   = win_job[win_index];
      end else begin
        win_valid_next[win_index] = win_valid[win_index];
        win_job_next[win_index]   = win_job[win_index];
      end
    end
    win_placed = 1'b0;
    for (win_index = 0; win_index < WINDOW; win_index = win_index + 1) begin
      if (job_take && !win_placed && !win_valid_next[win_index]) begin
        win_valid_next[win_index] = 1'b1;
        win_job_next[win_index]   = job;
        win_placed                = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= {WINDOW{1'b0}};
    end else begin
      win_valid <= win_valid_next;
    end
  end

  always @(posedge clk) begin
    for (win_index = 0; win_index < WINDOW; win_index = win_index + 1) begin
      win_job[win_index] <= win_job_next[win_index];
    end
  end

  // ==========================================================================
  // Start outputs
  // ==========================================================================
  always @(*) begin
    start_valid = {CONTEXTS{1'b0}};
    if (issue_go) begin
      start_valid[issue_ctx] = 1'b1;
    end
    start_job   = issue_job;
    start_mode  = issue_mode;
    start_state = issue_state;
    start_hdr   = issue_rows;
  end

  // ==========================================================================
  // Table pins: streams with a job presented, waiting or running
  // ==========================================================================
  wire    [EL_DFA_KEY_W-1:0] job_in_key = job_key(job);
  reg     [       TABLE-1:0] tab_pinned;
  integer                    pin_entry;
  integer                    pin_source;

  always @(*) begin
    for (pin_entry = 0; pin_entry < TABLE; pin_entry = pin_entry + 1) begin
      tab_pinned[pin_entry] = job_valid && (job_in_key == tab_key[pin_entry]);
      for (pin_source = 0; pin_source < WINDOW; pin_source = pin_source + 1) begin
        if (win_valid[pin_source] && (win_key[pin_source] == tab_key[pin_entry])) begin
          tab_pinned[pin_entry] = 1'b1;
        end
      end
      for (pin_source = 0; pin_source < CONTEXTS; pin_source = pin_source + 1) begin
        if (ctx_busy[pin_source] && (ctx_key[pin_source] == tab_key[pin_entry])) begin
          tab_pinned[pin_entry] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Finish: any done context with its own entry or a free one
  // ==========================================================================
  // Every done context is tried, because the first may wait for a victim
  // that only the finish of another one can unpin.
  reg     [   TABLE-1:0] fin_row        [0:CONTEXTS-1];
  reg     [CONTEXTS-1:0] fin_own;
  reg                    fin_free;
  reg     [ TABLE_W-1:0] fin_free_entry;
  integer                fin_source;
  integer                fin_entry;

  always @(*) begin
    fin_free       = 1'b0;
    fin_free_entry = {TABLE_W{1'b0}};
    for (fin_entry = TABLE - 1; fin_entry >= 0; fin_entry = fin_entry - 1) begin
      if (!tab_used[fin_entry]) begin
        fin_free       = 1'b1;
        fin_free_entry = fin_entry[TABLE_W-1:0];
      end
    end
    for (fin_source = 0; fin_source < CONTEXTS; fin_source = fin_source + 1) begin
      for (fin_entry = 0; fin_entry < TABLE; fin_entry = fin_entry + 1) begin
        fin_row[fin_source][fin_entry] = tab_used[fin_entry] &&
            (tab_key[fin_entry] == ctx_key[fin_source]);
      end
      fin_own[fin_source] = |fin_row[fin_source];
    end
  end

  wire [CONTEXTS-1:0] fin_ready = ctx_done & (fin_own | {CONTEXTS{fin_free}});
  wire [CONTEXTS-1:0] fin_grant;

  el_rr_arb #(
      .N(CONTEXTS)
  ) u_fin_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (fin_ready),
      .grant (fin_grant),
      .accept(rec_room)
  );

  // Granted context and its entry
  reg                   fin_hit;
  reg     [  TABLE-1:0] fin_hit_row;
  reg     [TABLE_W-1:0] fin_hit_entry;
  reg     [  CTX_W-1:0] fin_ctx;
  integer               fin_pick;

  always @(*) begin
    fin_ctx     = {CTX_W{1'b0}};
    fin_hit_row = {TABLE{1'b0}};
    for (fin_pick = 0; fin_pick < CONTEXTS; fin_pick = fin_pick + 1) begin
      if (fin_grant[fin_pick]) begin
        fin_ctx     = fin_pick[CTX_W-1:0];
        fin_hit_row = fin_row[fin_pick];
      end
    end
    fin_hit       = |fin_hit_row;
    fin_hit_entry = {TABLE_W{1'b0}};
    for (fin_entry = 0; fin_entry < TABLE; fin_entry = fin_entry + 1) begin
      if (fin_hit_row[fin_entry]) begin
        fin_hit_entry = fin_entry[TABLE_W-1:0];
      end
    end
  end

  wire    [     EL_JOB_W-1:0] fin_job = ctx_job[fin_ctx*EL_JOB_W+:EL_JOB_W];
  wire    [ EL_DFA_KEY_W-1:0] fin_key = ctx_key[fin_ctx];
  wire    [EL_IMG_ADDR_W-1:0] fin_state = ctx_state[fin_ctx*EL_IMG_ADDR_W+:EL_IMG_ADDR_W];

  // Victims: live and unpinned entries
  reg                         vic_any;
  reg     [      TABLE_W-1:0] vic_entry;
  reg                         vic_old;
  reg     [      TABLE_W-1:0] vic_old_entry;
  integer                     vic_index;

  always @(*) begin
    vic_any       = 1'b0;
    vic_entry     = {TABLE_W{1'b0}};
    vic_old       = 1'b0;
    vic_old_entry = {TABLE_W{1'b0}};
    for (vic_index = TABLE - 1; vic_index >= 0; vic_index = vic_index - 1) begin
      if (tab_used[vic_index] && tab_live[vic_index] && !tab_pinned[vic_index]) begin
        vic_any   = 1'b1;
        vic_entry = vic_index[TABLE_W-1:0];
        if (tab_age[vic_index] == AGE_OLD) begin
          vic_old       = 1'b1;
          vic_old_entry = vic_index[TABLE_W-1:0];
        end
      end
    end
  end

  // A victim leaves for any done context without an entry, also in the cycle
  // of another finish. A finishing context pins its own entry, so the two
  // never meet on one entry and share one record.
  wire fin_go = (|fin_grant) && rec_room;
  wire evict_need = (|(ctx_done & ~fin_own)) && !fin_free && vic_any;
  wire evict_go = rec_room && (evict_need || vic_old);
  wire [TABLE_W-1:0] evict_entry = vic_old ? vic_old_entry : vic_entry;
  wire [TABLE_W-1:0] fin_entry_sel = fin_hit ? fin_hit_entry : fin_free_entry;

  assign finish = fin_go ? fin_grant : {CONTEXTS{1'b0}};

  // ==========================================================================
  // Records
  // ==========================================================================
  reg [EL_END_W-1:0] rec_end;
  reg [EL_END_W-1:0] rec_leave;

  always @(*) begin
    rec_end = {EL_END_W{1'b0}};
    rec_end[EL_END_KIND_LSB] = EL_END_KIND_JOB[0];
    rec_end[EL_END_FLOW_LSB+:EL_FLOW_W] = fin_job[EL_JOB_FLOW_LSB+:EL_FLOW_W];
    rec_end[EL_END_DIR_LSB] = fin_job[EL_JOB_DIR_LSB];
    rec_end[EL_END_DFA_LSB+:EL_DFA_IDX_W] = fin_job[EL_JOB_DFA_LSB+:EL_DFA_IDX_W];
    rec_end[EL_END_GEN_LSB+:EL_GEN_W] = fin_job[EL_JOB_GEN_LSB+:EL_GEN_W];
    rec_end[EL_END_EPOCH_LSB+:EL_EPOCH_W] = fin_job[EL_JOB_EPOCH_LSB+:EL_EPOCH_W];
    rec_end[EL_END_STATE_LSB+:EL_IMG_ADDR_W] = fin_state;
    rec_end[EL_END_TAG_LSB+:EL_JOB_TAG_W] = fin_job[EL_JOB_TAG_LSB+:EL_JOB_TAG_W];
    rec_end[EL_END_PKT_LSB+:EL_PKT_ID_W] = fin_job[EL_JOB_PKT_LSB+:EL_PKT_ID_W];

    rec_leave = {EL_END_W{1'b0}};
    rec_leave[EL_END_KIND_LSB] = EL_END_KIND_LEAVE[0];
    rec_leave[EL_END_FLOW_LSB+:EL_FLOW_W] = tab_key[evict_entry][EL_DFA_KEY_FLOW_LSB+:EL_FLOW_W];
    rec_leave[EL_END_DIR_LSB] = tab_key[evict_entry][EL_DFA_KEY_DIR_LSB];
    rec_leave[EL_END_DFA_LSB+:EL_DFA_IDX_W]     = tab_key[evict_entry][EL_DFA_KEY_DFA_LSB+:EL_DFA_IDX_W];
    rec_leave[EL_END_GEN_LSB+:EL_GEN_W] = tab_gen[evict_entry];
    rec_leave[EL_END_EPOCH_LSB+:EL_EPOCH_W] = tab_epoch[evict_entry];
    rec_leave[EL_END_STATE_LSB+:EL_IMG_ADDR_W] = tab_state[evict_entry];
  end

  assign rec_push = fin_go || evict_go;
  assign rec_data = {
    {(EL_IMG_WORD_W - EL_DFA_REC_HAS_LEAVE - 1) {1'b0}},
    evict_go,
    fin_go,
    {(EL_DFA_REC_HAS_END - EL_DFA_REC_LEAVE_LSB - EL_END_W) {1'b0}},
    rec_leave,
    {(EL_DFA_REC_LEAVE_LSB - EL_END_W) {1'b0}},
    rec_end
  };

  // ==========================================================================
  // Table update
  // ==========================================================================
  reg [TABLE-1:0] pend_up;
  reg [TABLE-1:0] pend_down;
  integer pend_index;

  always @(*) begin
    for (pend_index = 0; pend_index < TABLE; pend_index = pend_index + 1) begin
      pend_up[pend_index] = evict_go && (evict_entry == pend_index[TABLE_W-1:0]);
      pend_down[pend_index] = leave_done && tab_used[pend_index] &&
          (tab_key[pend_index] == leave_key) && (tab_pend[pend_index] != {EL_DFA_PEND_W{1'b0}});
    end
  end

  reg [EL_DFA_AGE_TICK_W-1:0] age_count;
  wire age_tick = (age_count == {EL_DFA_AGE_TICK_W{1'b1}});
  integer tab_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count      <= {EL_DFA_AGE_TICK_W{1'b0}};
      tab_used       <= {TABLE{1'b0}};
      tab_live       <= {TABLE{1'b0}};
      tab_live_valid <= {TABLE{1'b0}};
      for (tab_index = 0; tab_index < TABLE; tab_index = tab_index + 1) begin
        tab_pend[tab_index]     <= {EL_DFA_PEND_W{1'b0}};
        tab_live_ctx[tab_index] <= {CTX_W{1'b0}};
        tab_age[tab_index]      <= {EL_DFA_AGE_W{1'b0}};
      end
    end else begin
      age_count <= age_count + 1'b1;
      for (tab_index = 0; tab_index < TABLE; tab_index = tab_index + 1) begin
        // ageing
        if (age_tick && tab_live[tab_index] && (tab_age[tab_index] != AGE_OLD)) begin
          tab_age[tab_index] <= tab_age[tab_index] + 1'b1;
        end

        // live set given to another job
        if (issue_go && (tab_live_ctx[tab_index] == issue_ctx)) begin
          tab_live_valid[tab_index] <= 1'b0;
        end
        if (issue_go && issue_table[tab_index]) begin
          tab_age[tab_index] <= {EL_DFA_AGE_W{1'b0}};
        end

        // leave records sent and accepted
        tab_pend[tab_index] <= tab_pend[tab_index] + {{(EL_DFA_PEND_W - 1) {1'b0}}, pend_up[tab_index]} -
            {{(EL_DFA_PEND_W - 1) {1'b0}}, pend_down[tab_index]};

        // leaving entry released
        if (tab_used[tab_index] && !tab_live[tab_index] &&
            (tab_pend[tab_index] == {EL_DFA_PEND_W{1'b0}}) && !tab_pinned[tab_index]) begin
          tab_used[tab_index] <= 1'b0;
        end
      end

      if (evict_go) begin
        tab_live[evict_entry] <= 1'b0;
      end

      if (fin_go) begin
        tab_used[fin_entry_sel]       <= 1'b1;
        tab_live[fin_entry_sel]       <= 1'b1;
        tab_live_valid[fin_entry_sel] <= 1'b1;
        tab_age[fin_entry_sel]        <= {EL_DFA_AGE_W{1'b0}};
        tab_live_ctx[fin_entry_sel]   <= fin_ctx;
      end
    end
  end

  always @(posedge clk) begin
    if (fin_go) begin
      tab_key[fin_entry_sel]   <= fin_key;
      tab_gen[fin_entry_sel]   <= fin_job[EL_JOB_GEN_LSB+:EL_GEN_W];
      tab_epoch[fin_entry_sel] <= fin_job[EL_JOB_EPOCH_LSB+:EL_EPOCH_W];
      tab_state[fin_entry_sel] <= fin_state;
    end
  end

  assign job_ready = !win_valid[WINDOW-1];
  assign empty = !(|win_valid) && !(|tab_used);

endmodule
