// ============================================================================
// el_dfa_engine.v : one dFA engine with its contexts
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa_engine #(
    parameter integer CONTEXTS = 4
) (
    input wire clk,
    input wire rst_n,

    // jobs
    input  wire                job_valid,
    output wire                job_ready,
    input  wire [EL_JOB_W-1:0] job,

    // DFA headers and root store writes
    input wire [EL_DFA_HDRS*EL_DFA_HDR_W-1:0] hdr,
    input wire                                root_we,
    input wire [      EL_DFA_ROOT_ADDR_W-1:0] root_waddr,
    input wire [           EL_IMG_WORD_W-1:0] root_wdata,

    // rule memory
    output wire                     rm_valid,
    output wire [EL_IMG_ADDR_W-1:0] rm_addr,
    input  wire                     rm_grant,
    input  wire [EL_IMG_WORD_W-1:0] rm_data,

    // payload reads
    output wire                                                             fetch_valid,
    output wire [EL_DFA_FREQ_W+((CONTEXTS > 1) ? $clog2(CONTEXTS) : 1)-1:0] fetch_req,
    input  wire                                                             fetch_take,
    input  wire                                                             rsp_valid,
    input  wire [              ((CONTEXTS > 1) ? $clog2(CONTEXTS) : 1)-1:0] rsp_ctx,
    input  wire                                                             rsp_slot,
    input  wire                                                             rsp_skip,
    input  wire [                                            EL_WORD_W-1:0] rsp_data,
    input  wire [                                            EL_CELL_W-1:0] rsp_next,

    // matches and records
    output wire                    match_valid,
    output wire [  EL_MATCH_W-1:0] match,
    input  wire                    match_take,
    input  wire                    match_busy,
    output wire                    end_valid,
    output wire [    EL_END_W-1:0] end_rec,
    input  wire                    end_take,
    input  wire                    leave_done,
    input  wire [EL_DFA_KEY_W-1:0] leave_key,

    output wire scanned,
    output wire idle
);

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  // ==========================================================================
  // Context wiring
  // ==========================================================================
  wire    [                    CONTEXTS-1:0] ctx_start;
  wire    [                    EL_JOB_W-1:0] start_job;
  wire    [               EL_DFA_MODE_W-1:0] start_mode;
  wire    [               EL_IMG_ADDR_W-1:0] start_state;
  wire    [         EL_DFA_HDR_ROOT_LSB-1:0] start_hdr;
  wire    [     CONTEXTS*EL_DFA_PHASE_W-1:0] ctx_phase;
  wire    [           CONTEXTS*EL_JOB_W-1:0] ctx_job;
  wire    [      CONTEXTS*EL_IMG_ADDR_W-1:0] ctx_state;
  wire    [                    CONTEXTS-1:0] ctx_idle_fetch;
  wire    [                    CONTEXTS-1:0] ctx_finish;
  wire    [                    CONTEXTS-1:0] ctx_req_valid;
  wire    [      CONTEXTS*EL_DFA_KIND_W-1:0] ctx_req_kind;
  wire    [      CONTEXTS*EL_IMG_ADDR_W-1:0] ctx_req_addr;
  wire    [                    CONTEXTS-1:0] ctx_req_hit;
  wire    [                    CONTEXTS-1:0] ctx_req_take;
  wire    [                    CONTEXTS-1:0] ctx_ret;
  wire    [                    CONTEXTS-1:0] ctx_fresh_valid;
  wire    [      CONTEXTS*EL_DFA_KIND_W-1:0] ctx_fresh_kind;
  wire    [      CONTEXTS*EL_IMG_ADDR_W-1:0] ctx_fresh_addr;
  wire    [                    CONTEXTS-1:0] ctx_fresh_hit;
  wire    [                    CONTEXTS-1:0] ctx_held_accept;
  wire    [      CONTEXTS*EL_IMG_ADDR_W-1:0] ctx_held_match;
  wire    [                    CONTEXTS-1:0] ctx_credit_req;
  wire    [                    CONTEXTS-1:0] ctx_credit_grant;
  wire    [CONTEXTS*EL_IMG_PAIR_COUNT_W-1:0] ctx_left;
  wire    [                    CONTEXTS-1:0] ctx_root_want;
  wire    [                    CONTEXTS-1:0] ctx_root_urgent;
  wire    [ CONTEXTS*EL_DFA_ROOT_ADDR_W-1:0] ctx_root_addr;
  wire    [  CONTEXTS*EL_DFA_ROOT_SEL_W-1:0] ctx_root_sel;
  reg     [                    CONTEXTS-1:0] ctx_root_grant;
  wire    [                    CONTEXTS-1:0] ctx_ident_valid;
  wire    [      CONTEXTS*EL_IMG_ADDR_W-1:0] ctx_ident;
  wire    [     CONTEXTS*EL_DFA_MINFO_W-1:0] ctx_minfo;
  wire    [                    CONTEXTS-1:0] ctx_fetch_valid;
  wire    [      CONTEXTS*EL_DFA_FREQ_W-1:0] ctx_fetch_req;
  wire    [                    CONTEXTS-1:0] ctx_fetch_take;

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  // A: bank arbitration, X: word return, D: patch and next lookup
  reg                                        a_valid;
  reg     [                       CTX_W-1:0] a_ctx;
  reg     [               EL_DFA_KIND_W-1:0] a_kind;
  reg     [               EL_IMG_ADDR_W-1:0] a_addr;
  reg                                        a_hit;
  reg                                        x_valid;
  reg     [                       CTX_W-1:0] x_ctx;
  reg     [               EL_DFA_KIND_W-1:0] x_kind;
  reg     [               EL_IMG_ADDR_W-1:0] x_addr;
  reg                                        x_hit;
  reg                                        d_valid;
  reg     [                       CTX_W-1:0] d_ctx;
  reg     [               EL_DFA_KIND_W-1:0] d_kind;
  reg     [               EL_IMG_ADDR_W-1:0] d_addr;
  reg     [               EL_IMG_WORD_W-1:0] d_data;
  reg     [              EL_DFA_PAIRS_W-1:0] d_pairs;
  reg     [           EL_IMG_WORD_PAIRS-1:0] d_mask;
  reg                                        d_skip;
  reg     [         EL_IMG_FULL_BLOCK_W-1:0] d_block;

  // ==========================================================================
  // Request select: waiting requests first, then the response stage's own
  // ==========================================================================
  wire                                       sel_any = |ctx_req_valid;
  wire    [                    CONTEXTS-1:0] sel_grant;
  reg     [                       CTX_W-1:0] sel_ctx;
  reg     [               EL_DFA_KIND_W-1:0] sel_kind;
  reg     [               EL_IMG_ADDR_W-1:0] sel_addr;
  reg                                        sel_hit;
  integer                                    sel_index;

  el_rr_arb #(
      .N(CONTEXTS)
  ) u_req_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ctx_req_valid),
      .grant (sel_grant),
      .accept(sel_any)
  );

  always @(*) begin
    sel_ctx  = {CTX_W{1'b0}};
    sel_kind = {EL_DFA_KIND_W{1'b0}};
    sel_addr = {EL_IMG_ADDR_W{1'b0}};
    sel_hit  = 1'b0;
    for (sel_index = 0; sel_index < CONTEXTS; sel_index = sel_index + 1) begin
      if (sel_grant[sel_index]) begin
        sel_ctx  = sel_ctx | sel_index[CTX_W-1:0];
        sel_kind = sel_kind | ctx_req_kind[sel_index*EL_DFA_KIND_W+:EL_DFA_KIND_W];
        sel_addr = sel_addr | ctx_req_addr[sel_index*EL_IMG_ADDR_W+:EL_IMG_ADDR_W];
        sel_hit  = sel_hit | ctx_req_hit[sel_index];
      end
    end
  end

  assign ctx_req_take = sel_grant;

  wire                     fresh_valid = |ctx_fresh_valid;
  wire [EL_DFA_KIND_W-1:0] fresh_kind = ctx_fresh_kind[d_ctx*EL_DFA_KIND_W+:EL_DFA_KIND_W];
  wire [EL_IMG_ADDR_W-1:0] fresh_addr = ctx_fresh_addr[d_ctx*EL_IMG_ADDR_W+:EL_IMG_ADDR_W];
  wire                     fresh_hit = ctx_fresh_hit[d_ctx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      x_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      a_valid <= sel_any || fresh_valid;
      x_valid <= a_valid && (rm_grant || a_hit);
      d_valid <= x_valid;
    end
  end

  always @(posedge clk) begin
    if (sel_any) begin
      a_ctx  <= sel_ctx;
      a_kind <= sel_kind;
      a_addr <= sel_addr;
      a_hit  <= sel_hit;
    end else begin
      a_ctx  <= d_ctx;
      a_kind <= fresh_kind;
      a_addr <= fresh_addr;
      a_hit  <= fresh_hit;
    end
    x_ctx  <= a_ctx;
    x_kind <= a_kind;
    x_addr <= a_addr;
    x_hit  <= a_hit;
  end

  // A refused request goes back to its context, which is then offered
  // behind the other waiting contexts. A held-word request needs no bank.
  assign ctx_ret = (a_valid && !a_hit && !rm_grant) ?
      ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << a_ctx) : {CONTEXTS{1'b0}};
  assign rm_valid = a_valid && !a_hit;
  assign rm_addr = a_addr;

  // ==========================================================================
  // Word return: pairs aligned and masked by count
  // ==========================================================================
  // The held header names the state the context is in and carries no pairs
  reg [EL_IMG_ENT_HEADER_W-1:0] x_held_header;

  always @(*) begin
    x_held_header = {EL_IMG_ENT_HEADER_W{1'b0}};
    x_held_header[EL_IMG_ENT_ACCEPT] = ctx_held_accept[x_ctx];
    x_held_header[EL_IMG_ENT_MATCH_PTR_LSB+:EL_IMG_ENT_MATCH_PTR_W] =
        ctx_held_match[x_ctx*EL_IMG_ADDR_W+:EL_IMG_ADDR_W];
    x_held_header[EL_IMG_ENT_RESUME_PTR_LSB+:EL_IMG_ENT_RESUME_PTR_W] =
        ctx_ident[x_ctx*EL_IMG_ADDR_W+:EL_IMG_ADDR_W];
  end

  wire [EL_IMG_WORD_W-1:0] x_data = {
    rm_data[EL_IMG_WORD_W-1:EL_IMG_ENT_HEADER_W],
    x_hit ? x_held_header : rm_data[EL_IMG_ENT_HEADER_W-1:0]
  };
  wire [EL_IMG_PAIR_COUNT_W-1:0] x_entry_pairs = x_data[EL_IMG_ENT_PAIRS_LSB+:EL_IMG_ENT_PAIRS_W];
  wire [EL_IMG_PAIR_COUNT_W-1:0] x_left = ctx_left[x_ctx*EL_IMG_PAIR_COUNT_W+:EL_IMG_PAIR_COUNT_W];
  // An entry of the state the context is already in changes nothing
  wire [EL_IMG_ADDR_W-1:0] x_resume_ptr = x_data[EL_IMG_ENT_RESUME_PTR_LSB+:EL_IMG_ENT_RESUME_PTR_W];
  wire x_skip = (x_kind == EL_DFA_KIND_ENTRY) && ctx_ident_valid[x_ctx] &&
      (ctx_ident[x_ctx*EL_IMG_ADDR_W+:EL_IMG_ADDR_W] == x_resume_ptr);
  // A full record carries no inline pairs; its words follow in set order
  wire x_full = x_data[EL_IMG_ENT_FULL];
  // The entries left are a multiple of 32, so the block is 256 less that
  wire [EL_IMG_FULL_BLOCK_W-1:0] x_full_block = {EL_IMG_FULL_BLOCK_W{1'b0}} -
      x_left[EL_IMG_CHAR_W-1:EL_IMG_CHAR_W-EL_IMG_FULL_BLOCK_W];
  reg [EL_DFA_PAIRS_W-1:0] x_pairs;
  reg [EL_IMG_WORD_PAIRS-1:0] x_mask;
  integer x_slot;

  always @(*) begin
    x_mask = {EL_IMG_WORD_PAIRS{1'b0}};
    if (x_kind == EL_DFA_KIND_ENTRY) begin
      x_pairs = {
        {(EL_DFA_PAIRS_W - EL_DFA_INLINE_W) {1'b0}}, x_data[EL_IMG_ENT_INLINE_LSB+:EL_DFA_INLINE_W]
      };
      for (x_slot = 0; x_slot < EL_IMG_ENT_INLINE_PAIRS; x_slot = x_slot + 1) begin
        x_mask[x_slot] = !x_skip && !x_full && (x_entry_pairs > x_slot[EL_IMG_PAIR_COUNT_W-1:0]);
      end
    end else begin
      x_pairs = x_data[EL_DFA_PAIRS_W-1:0];
      if ((x_kind == EL_DFA_KIND_MORE) || (x_kind == EL_DFA_KIND_RESLIST)) begin
        for (x_slot = 0; x_slot < EL_IMG_WORD_PAIRS; x_slot = x_slot + 1) begin
          x_mask[x_slot] = (x_left > x_slot[EL_IMG_PAIR_COUNT_W-1:0]);
        end
      end
    end
  end

  always @(posedge clk) begin
    d_ctx   <= x_ctx;
    d_kind  <= x_kind;
    d_addr  <= x_addr;
    d_data  <= x_data;
    d_pairs <= x_pairs;
    d_mask  <= x_mask;
    d_skip  <= x_skip;
    d_block <= x_full_block;
  end

  // ==========================================================================
  // Patch decode, shared by the contexts
  // ==========================================================================
  wire [EL_IMG_SET_ENTRIES-1:0] patch_en;
  wire [      EL_IMG_SET_W-1:0] patch_data;

  el_dfa_patch u_patch (
      .full      (d_kind == EL_DFA_KIND_FULL),
      .block     (d_block),
      .data      (d_data),
      .pairs     (d_pairs),
      .mask      (d_mask),
      .patch_en  (patch_en),
      .patch_data(patch_data)
  );

  // ==========================================================================
  // Root store
  // ==========================================================================
  // One read a cycle: contexts waiting to look up first, then the context
  // whose request is in stage A, then any other context with a head byte.
  reg                              root_any;
  reg     [             CTX_W-1:0] root_ctx;
  reg                              root_valid_s1;
  reg     [             CTX_W-1:0] root_ctx_s1;
  reg     [ EL_DFA_ROOT_SEL_W-1:0] root_sel_s1;
  wire    [     EL_IMG_WORD_W-1:0] root_rdata;
  wire    [EL_DFA_ROOT_ADDR_W-1:0] root_raddr;
  integer                          root_index;

  always @(*) begin
    root_any = 1'b0;
    root_ctx = {CTX_W{1'b0}};
    for (root_index = CONTEXTS - 1; root_index >= 0; root_index = root_index - 1) begin
      if (ctx_root_want[root_index]) begin
        root_any = 1'b1;
        root_ctx = root_index[CTX_W-1:0];
      end
    end
    if (a_valid && ctx_root_want[a_ctx]) begin
      root_ctx = a_ctx;
    end
    for (root_index = CONTEXTS - 1; root_index >= 0; root_index = root_index - 1) begin
      if (ctx_root_urgent[root_index]) begin
        root_ctx = root_index[CTX_W-1:0];
      end
    end
    ctx_root_grant = root_any ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << root_ctx) : {CONTEXTS{1'b0}};
  end

  assign root_raddr = ctx_root_addr[root_ctx*EL_DFA_ROOT_ADDR_W+:EL_DFA_ROOT_ADDR_W];

  // Root write register
  // The rule memory's root write reaches every engine, so each engine writes
  // its root store from a register of its own. It stays inside the engine so
  // that synthesis cannot merge the copies of all engines into one flop.
  reg                          root_we_s1;
  reg [EL_DFA_ROOT_ADDR_W-1:0] root_waddr_s1;
  reg [     EL_IMG_WORD_W-1:0] root_wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_we_s1 <= 1'b0;
    end else begin
      root_we_s1 <= root_we;
    end
  end

  always @(posedge clk) begin
    if (root_we) begin
      root_waddr_s1 <= root_waddr;
      root_wdata_s1 <= root_wdata;
    end
  end

  el_ram_1r1w #(
      .WIDTH(EL_IMG_WORD_W),
      .DEPTH(EL_DFA_ROOT_ROWS)
  ) u_root (
      .clk  (clk),
      .re   (root_any),
      .raddr(root_raddr),
      .rdata(root_rdata),
      .we   (root_we_s1),
      .waddr(root_waddr_s1),
      .wdata(root_wdata_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_s1 <= 1'b0;
    end else begin
      root_valid_s1 <= root_any;
    end
  end

  always @(posedge clk) begin
    if (root_any) begin
      root_ctx_s1 <= root_ctx;
      root_sel_s1 <= ctx_root_sel[root_ctx*EL_DFA_ROOT_SEL_W+:EL_DFA_ROOT_SEL_W];
    end
  end

  wire [EL_IMG_INDEX_W-1:0] root_ret_index = root_rdata[root_sel_s1*EL_IMG_INDEX_W+:EL_IMG_INDEX_W];

  // ==========================================================================
  // Contexts
  // ==========================================================================
  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < CONTEXTS; ctx_index = ctx_index + 1) begin : g_ctx
      el_dfa_ctx u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .start_valid   (ctx_start[ctx_index]),
          .start_job     (start_job),
          .start_mode    (start_mode),
          .start_state   (start_state),
          .start_rows    (start_hdr[EL_DFA_HDR_ROWS_LSB+:EL_DFA_HDR_ROWS_W]),
          .phase         (ctx_phase[ctx_index*EL_DFA_PHASE_W+:EL_DFA_PHASE_W]),
          .job           (ctx_job[ctx_index*EL_JOB_W+:EL_JOB_W]),
          .state         (ctx_state[ctx_index*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]),
          .idle_fetch    (ctx_idle_fetch[ctx_index]),
          .finish        (ctx_finish[ctx_index]),
          .req_valid     (ctx_req_valid[ctx_index]),
          .req_kind      (ctx_req_kind[ctx_index*EL_DFA_KIND_W+:EL_DFA_KIND_W]),
          .req_addr      (ctx_req_addr[ctx_index*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]),
          .req_hit       (ctx_req_hit[ctx_index]),
          .req_take      (ctx_req_take[ctx_index]),
          .ret_valid     (ctx_ret[ctx_index]),
          .ret_kind      (a_kind),
          .ret_addr      (a_addr),
          .fresh_valid   (ctx_fresh_valid[ctx_index]),
          .fresh_kind    (ctx_fresh_kind[ctx_index*EL_DFA_KIND_W+:EL_DFA_KIND_W]),
          .fresh_addr    (ctx_fresh_addr[ctx_index*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]),
          .fresh_hit     (ctx_fresh_hit[ctx_index]),
          .fresh_direct  (!sel_any),
          .credit_req    (ctx_credit_req[ctx_index]),
          .credit_grant  (ctx_credit_grant[ctx_index]),
          .d_valid       (d_valid && (d_ctx == ctx_index[CTX_W-1:0])),
          .d_kind        (d_kind),
          .d_addr        (d_addr),
          .d_data        (d_data),
          .d_pairs       (d_pairs),
          .d_mask        (d_mask),
          .patch_en      (patch_en),
          .patch_data    (patch_data),
          .left          (ctx_left[ctx_index*EL_IMG_PAIR_COUNT_W+:EL_IMG_PAIR_COUNT_W]),
          .minfo         (ctx_minfo[ctx_index*EL_DFA_MINFO_W+:EL_DFA_MINFO_W]),
          .identity_valid(ctx_ident_valid[ctx_index]),
          .identity      (ctx_ident[ctx_index*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]),
          .held_accept   (ctx_held_accept[ctx_index]),
          .held_match    (ctx_held_match[ctx_index*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]),
          .d_skip        (d_skip),
          .d_block       (d_block),
          .root_want     (ctx_root_want[ctx_index]),
          .root_urgent   (ctx_root_urgent[ctx_index]),
          .root_addr     (ctx_root_addr[ctx_index*EL_DFA_ROOT_ADDR_W+:EL_DFA_ROOT_ADDR_W]),
          .root_sel      (ctx_root_sel[ctx_index*EL_DFA_ROOT_SEL_W+:EL_DFA_ROOT_SEL_W]),
          .root_grant    (ctx_root_grant[ctx_index]),
          .root_ret_valid(root_valid_s1 && (root_ctx_s1 == ctx_index[CTX_W-1:0])),
          .root_ret_index(root_ret_index),
          .fetch_valid   (ctx_fetch_valid[ctx_index]),
          .fetch_req     (ctx_fetch_req[ctx_index*EL_DFA_FREQ_W+:EL_DFA_FREQ_W]),
          .fetch_take    (ctx_fetch_take[ctx_index]),
          .rsp_valid     (rsp_valid && (rsp_ctx == ctx_index[CTX_W-1:0])),
          .rsp_slot      (rsp_slot),
          .rsp_skip      (rsp_skip),
          .rsp_data      (rsp_data),
          .rsp_next      (rsp_next)
      );
    end
  endgenerate

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  wire                     rec_room;
  wire                     rec_push;
  wire [EL_IMG_WORD_W-1:0] rec_data;
  wire                     sched_empty;

  el_dfa_sched #(
      .CONTEXTS(CONTEXTS)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job        (job),
      .hdr        (hdr),
      .ctx_phase  (ctx_phase),
      .ctx_job    (ctx_job),
      .ctx_state  (ctx_state),
      .start_valid(ctx_start),
      .start_job  (start_job),
      .start_mode (start_mode),
      .start_state(start_state),
      .start_hdr  (start_hdr),
      .finish     (ctx_finish),
      .rec_room   (rec_room),
      .rec_push   (rec_push),
      .rec_data   (rec_data),
      .leave_done (leave_done),
      .leave_key  (leave_key),
      .empty      (sched_empty)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================
  wire outq_empty;

  el_dfa_outq #(
      .CONTEXTS(CONTEXTS)
  ) u_outq (
      .clk         (clk),
      .rst_n       (rst_n),
      .match_push  (d_valid && (d_kind == EL_DFA_KIND_MATCH)),
      .match_word  (d_data),
      .match_info  (ctx_minfo[d_ctx*EL_DFA_MINFO_W+:EL_DFA_MINFO_W]),
      .credit_req  (ctx_credit_req),
      .credit_grant(ctx_credit_grant),
      .rec_room    (rec_room),
      .rec_push    (rec_push),
      .rec_data    (rec_data),
      .match_valid (match_valid),
      .match       (match),
      .match_take  (match_take),
      .match_busy  (match_busy),
      .end_valid   (end_valid),
      .end_rec     (end_rec),
      .end_take    (end_take),
      .empty       (outq_empty)
  );

  // ==========================================================================
  // Payload read requests
  // ==========================================================================
  wire [EL_DFA_FREQ_W-1:0] fetch_merge_data;
  wire [        CTX_W-1:0] fetch_merge_ctx;

  el_dfa_merge #(
      .N    (CONTEXTS),
      .WIDTH(EL_DFA_FREQ_W)
  ) u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ctx_fetch_valid),
      .in_data   (ctx_fetch_req),
      .in_take   (ctx_fetch_take),
      .out_valid (fetch_valid),
      .out_ready (fetch_take),
      .out_data  (fetch_merge_data),
      .out_source(fetch_merge_ctx)
  );

  assign fetch_req = {fetch_merge_ctx, fetch_merge_data};

  // ==========================================================================
  // Status
  // ==========================================================================
  wire ctx_all_free = (ctx_phase == {CONTEXTS * EL_DFA_PHASE_W{1'b0}});

  assign scanned = d_valid && (d_kind == EL_DFA_KIND_ENTRY);
  assign idle = sched_empty && ctx_all_free && (&ctx_idle_fetch) && outq_empty &&
      !a_valid && !x_valid && !d_valid && !fetch_valid;

endmodule
