// ============================================================================
// el_dfa_rmem.v : banked rule memory, crossbar and header flops
// ============================================================================

`include "el_defs.vh"
`include "el_img_defs.vh"
`include "el_dfa_defs.vh"

module el_dfa_rmem #(
    parameter integer ENGINES = 16,
    parameter integer BANKS   = 64
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [                 ENGINES-1:0] req_valid,
    input  wire [   ENGINES*EL_IMG_ADDR_W-1:0] req_addr,
    output wire [                 ENGINES-1:0] req_grant,
    output wire [   ENGINES*EL_IMG_WORD_W-1:0] rsp_data,
    input  wire                                rld_valid,
    output wire                                rld_ready,
    input  wire                                rld_target,
    input  wire [                EL_GEN_W-1:0] rld_gen,
    input  wire [            EL_DFA_IDX_W-1:0] rld_dfa,
    input  wire [          EL_RULE_ADDR_W-1:0] rld_addr,
    input  wire [               EL_WORD_W-1:0] rld_data,
    output wire [EL_DFA_HDRS*EL_DFA_HDR_W-1:0] hdr,
    output reg                                 root_we,
    output reg  [      EL_DFA_ROOT_ADDR_W-1:0] root_waddr,
    output reg  [           EL_IMG_WORD_W-1:0] root_wdata
);

  localparam integer BANK_W = $clog2(BANKS);
  localparam integer ROW_W = EL_IMG_ADDR_W - BANK_W;
  localparam integer ROWS = 1 << ROW_W;

  // ==========================================================================
  // Request fields
  // ==========================================================================
  wire [BANK_W-1:0] rmem_bank[0:ENGINES-1];
  wire [ ROW_W-1:0] rmem_row [0:ENGINES-1];

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_field
      assign rmem_bank[engine] = req_addr[engine*EL_IMG_ADDR_W+:BANK_W];
      assign rmem_row[engine]  = req_addr[engine*EL_IMG_ADDR_W+BANK_W+:ROW_W];
    end
  endgenerate

  // ==========================================================================
  // Same-word match between engines
  // ==========================================================================
  // Two engines naming one word share its bank, so a request that matches a
  // bank winner's address is granted with it and gets the broadcast data.
  reg [ENGINES-1:0] rmem_same[0:ENGINES-1];
  integer same_row;
  integer same_col;

  always @(*) begin
    for (same_row = 0; same_row < ENGINES; same_row = same_row + 1) begin
      for (same_col = 0; same_col < ENGINES; same_col = same_col + 1) begin
        rmem_same[same_row][same_col] = req_valid[same_col] &&
            (req_addr[same_row*EL_IMG_ADDR_W+:EL_IMG_ADDR_W] ==
             req_addr[same_col*EL_IMG_ADDR_W+:EL_IMG_ADDR_W]);
      end
    end
  end

  // ==========================================================================
  // Bank arbitration and macros
  // ==========================================================================
  wire [ENGINES-1:0] rmem_win[0:BANKS-1];
  wire [BANKS-1:0] rmem_bank_busy;
  wire [BANKS*EL_IMG_WORD_W-1:0] rmem_rdata;
  wire [BANK_W-1:0] rld_bank = rld_addr[BANK_W-1:0];
  wire [ROW_W-1:0] rld_row = rld_addr[BANK_W+:ROW_W];
  wire rld_rule = rld_valid && (rld_target == EL_RLD_TGT_RULE[0]);

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg     [ENGINES-1:0] bank_req;
      reg     [  ROW_W-1:0] bank_row;
      integer               bank_engine;

      always @(*) begin
        for (bank_engine = 0; bank_engine < ENGINES; bank_engine = bank_engine + 1) begin
          bank_req[bank_engine] = req_valid[bank_engine] &&
              (rmem_bank[bank_engine] == bank[BANK_W-1:0]);
        end
      end

      el_rr_arb #(
          .N(ENGINES)
      ) u_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (bank_req),
          .grant (rmem_win[bank]),
          .accept(1'b1)
      );

      always @(*) begin
        bank_row = {ROW_W{1'b0}};
        for (bank_engine = 0; bank_engine < ENGINES; bank_engine = bank_engine + 1) begin
          if (rmem_win[bank][bank_engine]) begin
            bank_row = bank_row | rmem_row[bank_engine];
          end
        end
      end

      assign rmem_bank_busy[bank] = |bank_req;

      wire bank_write = rld_rule && (rld_bank == bank[BANK_W-1:0]) && !(|bank_req);

      el_ram_sp #(
          .WIDTH(EL_IMG_WORD_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .en   ((|bank_req) || bank_write),
          .we   (bank_write),
          .addr (bank_write ? rld_row : bank_row),
          .wdata(rld_data),
          .rdata(rmem_rdata[bank*EL_IMG_WORD_W+:EL_IMG_WORD_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Grants
  // ==========================================================================
  reg     [ENGINES-1:0] rmem_winners;
  integer               winner_bank;

  always @(*) begin
    rmem_winners = {ENGINES{1'b0}};
    for (winner_bank = 0; winner_bank < BANKS; winner_bank = winner_bank + 1) begin
      rmem_winners = rmem_winners | rmem_win[winner_bank];
    end
  end

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_grant
      assign req_grant[engine] = req_valid[engine] && (|(rmem_winners & rmem_same[engine]));
    end
  endgenerate

  // ==========================================================================
  // Return crossbar
  // ==========================================================================
  reg     [BANK_W-1:0] rmem_bank_s1  [0:ENGINES-1];
  integer              return_engine;

  always @(posedge clk) begin
    for (return_engine = 0; return_engine < ENGINES; return_engine = return_engine + 1) begin
      if (req_grant[return_engine]) begin
        rmem_bank_s1[return_engine] <= rmem_bank[return_engine];
      end
    end
  end

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_return
      assign rsp_data[engine*EL_IMG_WORD_W+:EL_IMG_WORD_W] =
          rmem_rdata[rmem_bank_s1[engine]*EL_IMG_WORD_W+:EL_IMG_WORD_W];
    end
  endgenerate

  // ==========================================================================
  // DFA headers
  // ==========================================================================
  reg [EL_DFA_HDR_W-1:0] rmem_hdr[0:EL_DFA_HDRS-1];
  wire [$clog2(EL_DFA_HDRS)-1:0] rld_hdr_index = {rld_gen, rld_dfa};
  integer hdr_index;
  integer hdr_group;

  reg [EL_DFA_HDR_W-1:0] rld_hdr_word;
  always @(*) begin
    rld_hdr_word = {EL_DFA_HDR_W{1'b0}};
    for (hdr_group = 0; hdr_group < EL_IMG_GROUPS; hdr_group = hdr_group + 1) begin
      rld_hdr_word[EL_DFA_HDR_ROWS_LSB+hdr_group*EL_DFA_ROW_W+:EL_DFA_ROW_W] =
          rld_data[EL_IMG_DFA_REGION_LSB+hdr_group*EL_IMG_DFA_REGION_W+EL_IMG_BANK_W+:EL_DFA_ROW_W];
    end
    rld_hdr_word[EL_DFA_HDR_ROOT_LSB+:EL_IMG_ADDR_W] =
        rld_data[EL_IMG_DFA_ROOT_SET_LSB+:EL_IMG_DFA_ROOT_SET_W];
    rld_hdr_word[EL_DFA_HDR_ENTRY_LSB+:EL_IMG_ADDR_W] =
        rld_data[EL_IMG_DFA_ROOT_ENT_LSB+:EL_IMG_DFA_ROOT_ENT_W];
  end

  // A header written for DFA 0 starts a new image in its generation slot,
  // so the other headers of that slot stop naming root-set words.
  reg [EL_DFA_HDRS-1:0] rmem_hdr_live;
  wire rld_hdr = rld_valid && (rld_target == EL_RLD_TGT_HDR[0]);

  reg [EL_DFA_HDRS-1:0] rmem_hdr_keep;

  always @(*) begin
    for (hdr_index = 0; hdr_index < EL_DFA_HDRS; hdr_index = hdr_index + 1) begin
      rmem_hdr_keep[hdr_index] = (rld_dfa != {EL_DFA_IDX_W{1'b0}}) ||
          ((hdr_index / EL_DFAS) != {{(32 - EL_GEN_W) {1'b0}}, rld_gen});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmem_hdr_live <= {EL_DFA_HDRS{1'b0}};
    end else if (rld_hdr) begin
      rmem_hdr_live <= (rmem_hdr_live & rmem_hdr_keep) | ({{(EL_DFA_HDRS - 1) {1'b0}}, 1'b1} << rld_hdr_index);
    end
  end

  always @(posedge clk) begin
    if (rld_hdr) begin
      rmem_hdr[rld_hdr_index] <= rld_hdr_word;
    end
  end

  // ==========================================================================
  // Root store writes
  // ==========================================================================
  // A rule word inside the root set of a live header of the slot being
  // loaded is copied into that root store slot of every engine. Headers come
  // before the rule words of their image.
  reg                              root_hit;
  reg     [EL_DFA_ROOT_ADDR_W-1:0] root_hit_addr;
  reg     [     EL_IMG_ADDR_W-1:0] root_offset;
  integer                          root_dfa;

  always @(*) begin
    root_hit      = 1'b0;
    root_hit_addr = {EL_DFA_ROOT_ADDR_W{1'b0}};
    root_offset   = {EL_IMG_ADDR_W{1'b0}};
    for (root_dfa = EL_DFAS - 1; root_dfa >= 0; root_dfa = root_dfa - 1) begin
      root_offset = rld_addr - rmem_hdr[{rld_gen, root_dfa[EL_DFA_IDX_W-1:0]}][EL_DFA_HDR_ROOT_LSB+:EL_IMG_ADDR_W];
      if (rmem_hdr_live[{rld_gen, root_dfa[EL_DFA_IDX_W-1:0]}] &&
          (root_offset < EL_IMG_ROOT_WORDS[EL_IMG_ADDR_W-1:0])) begin
        root_hit      = 1'b1;
        root_hit_addr = {rld_gen, root_dfa[EL_DFA_IDX_W-1:0], root_offset[2:0]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_we <= 1'b0;
    end else begin
      root_we <= rld_rule && rld_ready && root_hit;
    end
  end

  always @(posedge clk) begin
    if (rld_rule && rld_ready && root_hit) begin
      root_waddr <= root_hit_addr;
      root_wdata <= rld_data;
    end
  end

  generate
    for (engine = 0; engine < EL_DFA_HDRS; engine = engine + 1) begin : g_hdr
      assign hdr[engine*EL_DFA_HDR_W+:EL_DFA_HDR_W] = rmem_hdr[engine];
    end
  endgenerate

  assign rld_ready = (rld_target == EL_RLD_TGT_HDR[0]) || !rmem_bank_busy[rld_bank];

endmodule
