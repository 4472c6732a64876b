// ============================================================================
// el_pbuf_banks.v : data banks, link table and their arbitration
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_banks (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [          EL_PBUF_REQS-1:0] req_valid,
    input  wire [EL_PBUF_REQS*EL_CELL_W-1:0] req_cell,
    input  wire [          EL_PBUF_REQS-1:0] req_word,
    input  wire [          EL_PBUF_REQS-1:0] req_data_en,
    input  wire [          EL_PBUF_REQS-1:0] req_write,
    input  wire [          EL_PBUF_REQS-1:0] req_link_use,
    input  wire [          EL_PBUF_REQS-1:0] req_aged,
    input  wire [EL_PBUF_REQS*EL_CELL_W-1:0] req_link,
    input  wire [             EL_WORD_W-1:0] prs_wdata,
    input  wire [             EL_WORD_W-1:0] rsm_wdata,
    output wire [          EL_PBUF_REQS-1:0] grant,
    output wire [             EL_WORD_W-1:0] egress_rdata,
    output wire [             EL_WORD_W-1:0] dfa_rdata,
    output wire [             EL_WORD_W-1:0] rsm_rdata,
    output wire [             EL_CELL_W-1:0] link_rdata,
    output wire                              link_write,
    output wire [             EL_CELL_W-1:0] link_write_cell
);

  // ==========================================================================
  // Link port arbitration
  // ==========================================================================
  // One link access per cycle. Egress goes first, then an aged read, then
  // ingress, so that egress and ingress keep the line rate and a read waits
  // a bounded time. The others take turns. A request that needs both the
  // link port and a data bank is granted only with both in the same cycle.
  wire [EL_PBUF_REQS-1:0] link_req = req_valid & req_link_use;
  wire link_first = link_req[EL_PBUF_REQ_EGRESS];
  wire [EL_PBUF_REQS-1:0] link_aged_req = link_req & req_aged & {EL_PBUF_REQS{!link_first}};
  wire [EL_PBUF_REQS-1:0] link_aged = link_aged_req & (~link_aged_req + 1'b1);
  wire link_aged_any = |link_aged_req;
  wire link_second = link_req[EL_PBUF_REQ_PRS] && !link_first && !link_aged_any;
  wire link_turns = !link_first && !link_aged_any && !link_second;
  wire [EL_PBUF_LINK_RR_REQS-1:0] link_rr_grant;
  wire [EL_PBUF_REQS-1:0] link_sel = {link_rr_grant, link_second, link_first} | link_aged;
  wire link_go;

  el_rr_arb #(
      .N(EL_PBUF_LINK_RR_REQS)
  ) u_link_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (link_req[EL_PBUF_REQS-1:2] & {EL_PBUF_LINK_RR_REQS{link_turns}}),
      .grant (link_rr_grant),
      .accept(link_go)
  );

  wire [EL_PBUF_REQS-1:0] link_ok = ~req_link_use | link_sel;

  // ==========================================================================
  // Data banks
  // ==========================================================================
  wire [EL_WORD_W-1:0] bank_rdata[0:EL_PBUF_BANKS-1];
  wire [EL_PBUF_BANKS*EL_PBUF_REQS-1:0] bank_grant;

  genvar bank_index;
  genvar req_index;
  generate
    for (bank_index = 0; bank_index < EL_PBUF_BANKS; bank_index = bank_index + 1) begin : g_bank
      wire [EL_PBUF_REQS-1:0] bank_req;
      wire [EL_PBUF_REQS-1:0] bank_aged_req;
      wire [EL_PBUF_REQS-1:0] bank_aged;
      wire bank_turns;
      wire [EL_PBUF_RR_REQS-1:0] bank_rr_grant;
      wire [EL_PBUF_REQS-1:0] bank_sel;
      reg [EL_CELL_W-1:0] bank_cell;
      reg bank_word;
      reg bank_data_en;
      reg bank_write;
      integer sel_index;

      for (req_index = 0; req_index < EL_PBUF_REQS; req_index = req_index + 1) begin : g_req
        assign bank_req[req_index] = req_valid[req_index] && req_data_en[req_index] &&
            link_ok[req_index] &&
            (req_cell[req_index*EL_CELL_W+:EL_PBUF_BANK_W] == bank_index);
      end

      // Egress first, then an aged read, round robin among the rest
      assign bank_aged_req = bank_req & req_aged & {EL_PBUF_REQS{!bank_req[EL_PBUF_REQ_EGRESS]}};
      assign bank_aged = bank_aged_req & (~bank_aged_req + 1'b1);
      assign bank_turns = !bank_req[EL_PBUF_REQ_EGRESS] && !(|bank_aged_req);

      el_rr_arb #(
          .N(EL_PBUF_RR_REQS)
      ) u_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (bank_req[EL_PBUF_REQS-1:1] & {EL_PBUF_RR_REQS{bank_turns}}),
          .grant (bank_rr_grant),
          .accept(1'b1)
      );

      assign bank_sel = {bank_rr_grant, bank_req[EL_PBUF_REQ_EGRESS]} | bank_aged;
      assign bank_grant[bank_index*EL_PBUF_REQS+:EL_PBUF_REQS] = bank_sel;

      // Granted request
      always @(*) begin
        bank_cell    = {EL_CELL_W{1'b0}};
        bank_word    = 1'b0;
        bank_data_en = 1'b0;
        bank_write   = 1'b0;
        for (sel_index = 0; sel_index < EL_PBUF_REQS; sel_index = sel_index + 1) begin
          if (bank_sel[sel_index]) begin
            bank_cell    = bank_cell | req_cell[sel_index*EL_CELL_W+:EL_CELL_W];
            bank_word    = bank_word | req_word[sel_index];
            bank_data_en = bank_data_en | req_data_en[sel_index];
            bank_write   = bank_write | req_write[sel_index];
          end
        end
      end

      // Data words: row {cell[10:4], word}
      el_ram_sp #(
          .WIDTH(EL_WORD_W),
          .DEPTH(EL_PBUF_BANK_DEPTH)
      ) u_data (
          .clk  (clk),
          .en   (bank_data_en),
          .we   (bank_write),
          .addr ({bank_cell[EL_CELL_W-1:EL_PBUF_BANK_W], bank_word}),
          .wdata(bank_sel[EL_PBUF_REQ_PRS] ? prs_wdata : rsm_wdata),
          .rdata(bank_rdata[bank_index])
      );
    end
  endgenerate

  // ==========================================================================
  // Grants per requester
  // ==========================================================================
  reg [EL_PBUF_REQS-1:0] bank_any;
  integer grant_bank;

  always @(*) begin
    bank_any = {EL_PBUF_REQS{1'b0}};
    for (grant_bank = 0; grant_bank < EL_PBUF_BANKS; grant_bank = grant_bank + 1) begin
      bank_any = bank_any | bank_grant[grant_bank*EL_PBUF_REQS+:EL_PBUF_REQS];
    end
  end

  // Link-only requests (the drop walker) need no bank
  wire [EL_PBUF_REQS-1:0] grant_all = (bank_any & req_data_en) |
      (link_sel & req_valid & ~req_data_en);

  assign grant   = grant_all;
  assign link_go = |(link_sel & grant_all);

  // ==========================================================================
  // Link table
  // ==========================================================================
  reg [EL_CELL_W-1:0] link_cell;
  reg [EL_CELL_W-1:0] link_wdata;
  reg link_we;
  integer link_index;

  always @(*) begin
    link_cell  = {EL_CELL_W{1'b0}};
    link_wdata = {EL_CELL_W{1'b0}};
    link_we    = 1'b0;
    for (link_index = 0; link_index < EL_PBUF_REQS; link_index = link_index + 1) begin
      if (link_sel[link_index]) begin
        link_cell  = link_cell | req_cell[link_index*EL_CELL_W+:EL_CELL_W];
        link_wdata = link_wdata | req_link[link_index*EL_CELL_W+:EL_CELL_W];
        link_we    = link_we | req_write[link_index];
      end
    end
  end

  // Next cell of every cell, read beside the word that needs it
  el_ram_sp #(
      .WIDTH(EL_CELL_W),
      .DEPTH(EL_CELLS)
  ) u_link (
      .clk  (clk),
      .en   (link_go),
      .we   (link_we),
      .addr (link_cell),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  assign link_write      = link_go && link_we;
  assign link_write_cell = link_cell;

  // ==========================================================================
  // Read return select
  // ==========================================================================
  reg [EL_PBUF_BANK_W-1:0] egress_bank_s1;
  reg [EL_PBUF_BANK_W-1:0] dfa_bank_s1;
  reg [EL_PBUF_BANK_W-1:0] rsm_bank_s1;

  always @(posedge clk) begin
    if (grant_all[EL_PBUF_REQ_EGRESS]) begin
      egress_bank_s1 <= req_cell[EL_PBUF_REQ_EGRESS*EL_CELL_W+:EL_PBUF_BANK_W];
    end
    if (grant_all[EL_PBUF_REQ_DFA]) begin
      dfa_bank_s1 <= req_cell[EL_PBUF_REQ_DFA*EL_CELL_W+:EL_PBUF_BANK_W];
    end
    if (grant_all[EL_PBUF_REQ_RSM_RD]) begin
      rsm_bank_s1 <= req_cell[EL_PBUF_REQ_RSM_RD*EL_CELL_W+:EL_PBUF_BANK_W];
    end
  end

  assign egress_rdata = bank_rdata[egress_bank_s1];
  assign dfa_rdata    = bank_rdata[dfa_bank_s1];
  assign rsm_rdata    = bank_rdata[rsm_bank_s1];

endmodule
