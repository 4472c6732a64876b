// ============================================================================
// el_dfa.v : dFA engines, rule memory and output merges
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa #(
    parameter integer ENGINES  = EL_ENGINES,
    parameter integer CONTEXTS = EL_CONTEXTS,
    parameter integer BANKS    = EL_RULE_BANKS
) (
    input wire clk,
    input wire rst_n,

    // jobs from the dispatcher
    input  wire [         ENGINES-1:0] job_valid,
    output wire [         ENGINES-1:0] job_ready,
    input  wire [ENGINES*EL_JOB_W-1:0] job,

    // job end and stream leave records
    output wire                end_valid,
    input  wire                end_ready,
    output wire [EL_END_W-1:0] end_rec,

    // matches
    output wire                  match_valid,
    input  wire                  match_ready,
    output wire [EL_MATCH_W-1:0] match,

    // payload reads
    output wire                    pbuf_rd_valid,
    input  wire                    pbuf_rd_ready,
    output wire [   EL_CELL_W-1:0] pbuf_rd_cell,
    output wire                    pbuf_rd_word,
    output wire [EL_PRD_TAG_W-1:0] pbuf_rd_tag,
    input  wire                    pbuf_rsp_valid,
    input  wire [   EL_WORD_W-1:0] pbuf_rsp_data,
    input  wire [   EL_CELL_W-1:0] pbuf_rsp_next,
    input  wire [EL_PRD_TAG_W-1:0] pbuf_rsp_tag,

    // rule load
    input  wire                      rld_valid,
    output wire                      rld_ready,
    input  wire                      rld_target,
    input  wire [      EL_GEN_W-1:0] rld_gen,
    input  wire [  EL_DFA_IDX_W-1:0] rld_dfa,
    input  wire [EL_RULE_ADDR_W-1:0] rld_addr,
    input  wire [     EL_WORD_W-1:0] rld_data,

    output reg  [4:0] cnt_bytes,
    output wire       idle
);

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam integer FETCH_W = EL_DFA_FREQ_W + CTX_W;
  localparam integer TAG_USED = EL_DFA_TAG_CTX_LSB + CTX_W + ENGINE_W;
  localparam integer TAG_ENGINE_LSB = EL_DFA_TAG_CTX_LSB + CTX_W;

  // ==========================================================================
  // Port enable after reset
  // ==========================================================================
  reg dfa_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfa_run <= 1'b0;
    end else begin
      dfa_run <= 1'b1;
    end
  end

  // ==========================================================================
  // Rule memory
  // ==========================================================================
  wire [                 ENGINES-1:0] rm_valid;
  wire [   ENGINES*EL_IMG_ADDR_W-1:0] rm_addr;
  wire [                 ENGINES-1:0] rm_grant;
  wire [   ENGINES*EL_IMG_WORD_W-1:0] rm_data;
  wire [EL_DFA_HDRS*EL_DFA_HDR_W-1:0] hdr;
  wire                                rmem_rld_ready;
  wire                                root_we;
  wire [      EL_DFA_ROOT_ADDR_W-1:0] root_waddr;
  wire [           EL_IMG_WORD_W-1:0] root_wdata;

  el_dfa_rmem #(
      .ENGINES(ENGINES),
      .BANKS  (BANKS)
  ) u_rmem (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (rm_valid),
      .req_addr  (rm_addr),
      .req_grant (rm_grant),
      .rsp_data  (rm_data),
      .rld_valid (rld_valid && dfa_run),
      .rld_ready (rmem_rld_ready),
      .rld_target(rld_target),
      .rld_gen   (rld_gen),
      .rld_dfa   (rld_dfa),
      .rld_addr  (rld_addr),
      .rld_data  (rld_data),
      .hdr       (hdr),
      .root_we   (root_we),
      .root_waddr(root_waddr),
      .root_wdata(root_wdata)
  );

  assign rld_ready = rmem_rld_ready && dfa_run;

  // ==========================================================================
  // Payload responses
  // ==========================================================================
  reg                    rsp_valid_s1;
  reg [EL_PRD_TAG_W-1:0] rsp_tag_s1;
  reg [   EL_WORD_W-1:0] rsp_data_s1;
  reg [   EL_CELL_W-1:0] rsp_next_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1 <= 1'b0;
    end else begin
      rsp_valid_s1 <= pbuf_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (pbuf_rsp_valid) begin
      rsp_tag_s1  <= pbuf_rsp_tag;
      rsp_data_s1 <= pbuf_rsp_data;
      rsp_next_s1 <= pbuf_rsp_next;
    end
  end

  wire [          ENGINE_W-1:0] rsp_engine = rsp_tag_s1[TAG_ENGINE_LSB+:ENGINE_W];

  // ==========================================================================
  // Engines
  // ==========================================================================
  wire [           ENGINES-1:0] eng_job_ready;
  wire [           ENGINES-1:0] eng_fetch_valid;
  wire [   ENGINES*FETCH_W-1:0] eng_fetch_req;
  wire [           ENGINES-1:0] eng_fetch_take;
  wire [           ENGINES-1:0] eng_match_valid;
  wire [ENGINES*EL_MATCH_W-1:0] eng_match;
  wire [           ENGINES-1:0] eng_match_take;
  wire [           ENGINES-1:0] eng_end_valid;
  wire [  ENGINES*EL_END_W-1:0] eng_end;
  wire [           ENGINES-1:0] eng_end_take;
  wire [           ENGINES-1:0] eng_scanned;
  wire [           ENGINES-1:0] eng_idle;
  wire [           ENGINES-1:0] eng_match_busy;
  wire [           ENGINES-1:0] eng_leave_done;
  wire [      EL_DFA_KEY_W-1:0] leave_key;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      el_dfa_engine #(
          .CONTEXTS(CONTEXTS)
      ) u_engine (
          .clk        (clk),
          .rst_n      (rst_n),
          .job_valid  (job_valid[engine] && dfa_run),
          .job_ready  (eng_job_ready[engine]),
          .job        (job[engine*EL_JOB_W+:EL_JOB_W]),
          .hdr        (hdr),
          .root_we    (root_we),
          .root_waddr (root_waddr),
          .root_wdata (root_wdata),
          .rm_valid   (rm_valid[engine]),
          .rm_addr    (rm_addr[engine*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]),
          .rm_grant   (rm_grant[engine]),
          .rm_data    (rm_data[engine*EL_IMG_WORD_W+:EL_IMG_WORD_W]),
          .fetch_valid(eng_fetch_valid[engine]),
          .fetch_req  (eng_fetch_req[engine*FETCH_W+:FETCH_W]),
          .fetch_take (eng_fetch_take[engine]),
          .rsp_valid  (rsp_valid_s1 && (rsp_engine == engine[ENGINE_W-1:0])),
          .rsp_ctx    (rsp_tag_s1[EL_DFA_TAG_CTX_LSB+:CTX_W]),
          .rsp_slot   (rsp_tag_s1[EL_DFA_TAG_SLOT]),
          .rsp_skip   (rsp_tag_s1[EL_DFA_TAG_SKIP]),
          .rsp_data   (rsp_data_s1),
          .rsp_next   (rsp_next_s1),
          .match_valid(eng_match_valid[engine]),
          .match      (eng_match[engine*EL_MATCH_W+:EL_MATCH_W]),
          .match_take (eng_match_take[engine]),
          .match_busy (eng_match_busy[engine]),
          .end_valid  (eng_end_valid[engine]),
          .end_rec    (eng_end[engine*EL_END_W+:EL_END_W]),
          .end_take   (eng_end_take[engine]),
          .leave_done (eng_leave_done[engine]),
          .leave_key  (leave_key),
          .scanned    (eng_scanned[engine]),
          .idle       (eng_idle[engine])
      );
    end
  endgenerate

  assign job_ready = dfa_run ? eng_job_ready : {ENGINES{1'b0}};

  // ==========================================================================
  // Payload read merge
  // ==========================================================================
  wire [ FETCH_W-1:0] fetch_out;
  wire [ENGINE_W-1:0] fetch_engine;

  el_dfa_merge #(
      .N    (ENGINES),
      .WIDTH(FETCH_W)
  ) u_fetch_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (eng_fetch_valid),
      .in_data   (eng_fetch_req),
      .in_take   (eng_fetch_take),
      .out_valid (pbuf_rd_valid),
      .out_ready (pbuf_rd_ready),
      .out_data  (fetch_out),
      .out_source(fetch_engine)
  );

  assign pbuf_rd_cell = fetch_out[EL_DFA_FREQ_CELL_LSB+:EL_CELL_W];
  assign pbuf_rd_word = fetch_out[EL_DFA_FREQ_WORD];
  assign pbuf_rd_tag = {
    {(EL_PRD_TAG_W - TAG_USED) {1'b0}},
    fetch_engine,
    fetch_out[EL_DFA_FREQ_W+:CTX_W],
    fetch_out[EL_DFA_FREQ_SLOT],
    fetch_out[EL_DFA_FREQ_SKIP]
  };

  // ==========================================================================
  // Match merge
  // ==========================================================================
  wire [ENGINE_W-1:0] match_engine;

  el_dfa_merge #(
      .N    (ENGINES),
      .WIDTH(EL_MATCH_W)
  ) u_match_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (eng_match_valid),
      .in_data   (eng_match),
      .in_take   (eng_match_take),
      .out_valid (match_valid),
      .out_ready (match_ready),
      .out_data  (match),
      .out_source(match_engine)
  );

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_busy
      assign eng_match_busy[engine] = match_valid && (match_engine == engine[ENGINE_W-1:0]);
    end
  endgenerate

  // ==========================================================================
  // Record merge
  // ==========================================================================
  wire [ENGINE_W-1:0] end_engine;
  wire [EL_END_W-1:0] end_merged;
  wire                end_leave_done = end_valid && end_ready && end_rec[EL_END_KIND_LSB];

  el_dfa_merge #(
      .N    (ENGINES),
      .WIDTH(EL_END_W)
  ) u_end_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (eng_end_valid),
      .in_data   (eng_end),
      .in_take   (eng_end_take),
      .out_valid (end_valid),
      .out_ready (end_ready),
      .out_data  (end_merged),
      .out_source(end_engine)
  );

  // A LEAVE record names its engine in the tag field, which only job ends use
  assign end_rec = end_merged[EL_END_KIND_LSB] ? {
    end_merged[EL_END_W-1:EL_END_TAG_LSB+EL_JOB_TAG_W],
    {(EL_JOB_TAG_W - ENGINE_W) {1'b0}},
    end_engine,
    end_merged[EL_END_TAG_LSB-1:0]
  } : end_merged;

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_leave
      assign eng_leave_done[engine] = end_leave_done && (end_engine == engine[ENGINE_W-1:0]);
    end
  endgenerate

  assign leave_key = {
    end_rec[EL_END_DFA_LSB+:EL_DFA_IDX_W],
    end_rec[EL_END_DIR_LSB],
    end_rec[EL_END_FLOW_LSB+:EL_FLOW_W]
  };

  // ==========================================================================
  // Scan counter and idle
  // ==========================================================================
  reg [4:0] scan_count;
  integer scan_engine;

  always @(*) begin
    scan_count = 5'd0;
    for (scan_engine = 0; scan_engine < ENGINES; scan_engine = scan_engine + 1) begin
      scan_count = scan_count + {4'd0, eng_scanned[scan_engine]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_bytes <= 5'd0;
    end else begin
      cnt_bytes <= scan_count;
    end
  end

  assign idle = (&eng_idle) && !pbuf_rd_valid && !match_valid && !end_valid && !rsp_valid_s1;

endmodule
