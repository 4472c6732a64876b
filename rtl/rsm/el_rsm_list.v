// ============================================================================
// el_rsm_list.v : segment list record, insert and scans
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_list (
    input wire clk,
    input wire rst_n,

    // record load from DRAM or a fresh record
    input wire                     load_valid,
    input wire                     load_beat,
    input wire [EL_AXI_DATA_W-1:0] load_data,
    input wire                     clear,

    // command
    input wire                          cmd_dir,
    input wire [                  31:0] cmd_seq,
    input wire [          EL_LEN_W-1:0] cmd_plen,
    input wire                          cmd_fin,
    input wire                          cmd_take,
    input wire                          cmd_all,
    input wire                          cmd_pace,
    input wire [EL_RSM_ENT_BLOCK_W-1:0] insert_block,
    input wire [          EL_LEN_W-1:0] insert_plen,
    input wire                          insert_fin,

    // hold check
    input  wire                      eval,
    output reg                       full,
    output reg                       all_held,
    output reg  [EL_AUX_COUNT_W-1:0] dir_count,
    output reg  [              31:0] dir_low,
    output reg                       fin_conflict,

    // first overlapping entry that starts after the command's segment
    output reg                trim_any,
    output reg [EL_LEN_W-1:0] trim_plen,
    output reg                split_any,

    // overlapping entries, lowest first
    output wire                          ovl_any,
    output wire [EL_RSM_ENT_BLOCK_W-1:0] ovl_block,
    output wire [                  31:0] ovl_seq,
    output wire [          EL_LEN_W-1:0] ovl_plen,
    input  wire                          ovl_clear,

    // scan and release
    input  wire                          scan_start,
    output wire                          scan_busy,
    output wire                          rel_any,
    output wire                          rel_last,
    output wire [EL_RSM_ENT_BLOCK_W-1:0] rel_block,
    output wire [                  31:0] rel_seq,
    output wire [          EL_LEN_W-1:0] rel_plen,
    output wire                          rel_fin,
    input  wire                          rel_clear,

    // record to write back
    input  wire                     out_insert,
    output wire [EL_RSM_LIST_W-1:0] out_record
);

  // ==========================================================================
  // Record and entry fields
  // ==========================================================================
  reg  [ EL_RSM_LIST_W-1:0] list_record;
  reg  [ EL_RSM_LIST_W-1:0] kept_record;
  reg  [EL_RSM_ENTRIES-1:0] before_mask;
  reg  [EL_RSM_ENTRIES-1:0] rel_mask;
  reg  [EL_RSM_ENTRIES-1:0] ovl_mask;
  reg                       scan_on;

  wire [EL_RSM_ENTRIES-1:0] entry_valid;
  wire [EL_RSM_ENTRIES-1:0] entry_same;
  wire [EL_RSM_ENTRIES-1:0] entry_before;
  wire [EL_RSM_ENTRIES-1:0] entry_overlap;
  wire [EL_RSM_ENTRIES-1:0] entry_later;
  wire [EL_RSM_ENTRIES-1:0] entry_inside;
  wire [EL_RSM_ENTRIES-1:0] entry_past_fin;
  reg  [              31:0] cmd_end;
  reg  [              31:0] cmd_stop;
  wire                      cmd_bytes = (cmd_plen != {EL_LEN_W{1'b0}});

  // Command end, taken as the scan starts
  always @(posedge clk) begin
    if (scan_start) begin
      cmd_end  <= cmd_seq + {{(32 - EL_LEN_W) {1'b0}}, cmd_plen};
      // A FIN takes the sequence number after the payload
      cmd_stop <= cmd_seq + {{(32 - EL_LEN_W) {1'b0}}, cmd_plen} + {31'd0, cmd_fin};
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < EL_RSM_ENTRIES; entry = entry + 1) begin : g_entry
      wire [EL_RSM_ENTRY_W-1:0] word = list_record[entry*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W];
      wire [              31:0] seq = word[EL_RSM_ENT_SEQ_LSB+:32];
      wire [      EL_LEN_W-1:0] plen = word[EL_RSM_ENT_LEN_LSB+:EL_LEN_W];
      wire [              31:0] seg_end = seq + {{(32 - EL_LEN_W) {1'b0}}, plen};
      // Only the sign and zero of a serial difference are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [              31:0] seq_lead = cmd_seq - seq;
      wire [              31:0] end_lead = cmd_end - seq;
      wire [              31:0] seg_lead = seg_end - cmd_seq;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                      seq_after = !seq_lead[31];
      assign entry_valid[entry] = word[EL_RSM_ENT_VALID];
      assign entry_same[entry] = word[EL_RSM_ENT_VALID] && (word[EL_RSM_ENT_DIR] == cmd_dir);
      assign entry_before[entry] = word[EL_RSM_ENT_VALID] &&
          ((!word[EL_RSM_ENT_DIR] && cmd_dir) || (entry_same[entry] && seq_after));
      // Only payload bytes overlap; a FIN has no byte to compare
      assign entry_overlap[entry] = entry_same[entry] && cmd_bytes &&
          (plen != {EL_LEN_W{1'b0}}) &&
          !end_lead[31] && (end_lead != 32'd0) && !seg_lead[31] && (seg_lead != 32'd0);
      assign entry_later[entry] = entry_overlap[entry] && seq_lead[31];
      // A later entry that ends before the command leaves bytes on both sides
      assign entry_inside[entry] = entry_later[entry] &&
          (end_lead > {{(32 - EL_LEN_W) {1'b0}}, plen});
      // A payload byte at or beyond a held FIN's number conflicts with it
      assign entry_past_fin[entry] = entry_same[entry] && word[EL_RSM_ENT_FIN] && cmd_bytes &&
          !end_lead[31] && (end_lead > {{(32 - EL_LEN_W) {1'b0}}, plen});
    end
  endgenerate

  // ==========================================================================
  // Entry checks, registered during the scan
  // ==========================================================================
  // The record and the command do not change from the scan to the
  // evaluation that follows it. The checks are taken while the scan runs,
  // so the serial differences are not in series with the pick and the
  // subtraction of the trim.
  reg [EL_RSM_ENTRIES-1:0] entry_valid_s1;
  reg [EL_RSM_ENTRIES-1:0] entry_before_s1;
  reg [EL_RSM_ENTRIES-1:0] entry_overlap_s1;
  reg [EL_RSM_ENTRIES-1:0] entry_later_s1;
  reg [EL_RSM_ENTRIES-1:0] entry_inside_s1;
  reg [EL_RSM_ENTRIES-1:0] entry_past_fin_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_s1    <= {EL_RSM_ENTRIES{1'b0}};
      entry_before_s1   <= {EL_RSM_ENTRIES{1'b0}};
      entry_overlap_s1  <= {EL_RSM_ENTRIES{1'b0}};
      entry_later_s1    <= {EL_RSM_ENTRIES{1'b0}};
      entry_inside_s1   <= {EL_RSM_ENTRIES{1'b0}};
      entry_past_fin_s1 <= {EL_RSM_ENTRIES{1'b0}};
    end else if (scan_on) begin
      entry_valid_s1    <= entry_valid;
      entry_before_s1   <= entry_before;
      entry_overlap_s1  <= entry_overlap;
      entry_later_s1    <= entry_later;
      entry_inside_s1   <= entry_inside;
      entry_past_fin_s1 <= entry_past_fin;
    end
  end

  // ==========================================================================
  // Scan, one entry per cycle
  // ==========================================================================
  // Entries are sorted, so once an entry lies beyond the running end every
  // later entry of the direction does too. Without take the scan only
  // measures how far held bytes cover the command's segment.
  reg [EL_RSM_ENTRY_IDX_W-1:0] scan_index;
  reg [EL_RSM_ENTRY_IDX_W-1:0] keep_index;
  reg [31:0] scan_expect;

  reg [EL_RSM_ENTRY_W-1:0] scan_word;
  wire [EL_RSM_ENTRY_IDX_W-1:0] scan_next = scan_index + 1'b1;
  wire [31:0] scan_seq = scan_word[EL_RSM_ENT_SEQ_LSB+:32];
  wire [                  31:0] scan_end = scan_seq +
      {{(32 - EL_LEN_W) {1'b0}}, scan_word[EL_RSM_ENT_LEN_LSB+:EL_LEN_W]} +
      {31'd0, scan_word[EL_RSM_ENT_FIN]};
  // Only the sign of a serial difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] scan_lead = scan_expect - scan_seq;
  wire [31:0] scan_grow = scan_end - scan_expect;
  wire [31:0] cover_lead = scan_expect - cmd_stop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire scan_same = scan_word[EL_RSM_ENT_VALID] && (scan_word[EL_RSM_ENT_DIR] == cmd_dir);
  wire scan_reach = scan_same && !scan_lead[31];
  reg [EL_RSM_ENTRY_IDX_W:0] take_count;
  wire take_room = (take_count < EL_RSM_RELEASE_MAX[EL_RSM_ENTRY_IDX_W:0]);
  wire scan_take = scan_same && cmd_take && (cmd_all || (!scan_lead[31] && (!cmd_pace || take_room)));
  wire scan_keep = scan_word[EL_RSM_ENT_VALID] && !scan_take;

  // Lowest marked entry
  function [EL_RSM_ENTRY_IDX_W-1:0] lowest;
    input [EL_RSM_ENTRIES-1:0] mask;
    integer pick_index;
    begin
      lowest = {EL_RSM_ENTRY_IDX_W{1'b0}};
      for (pick_index = EL_RSM_ENTRIES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
        if (mask[pick_index]) begin
          lowest = pick_index[EL_RSM_ENTRY_IDX_W-1:0];
        end
      end
    end
  endfunction

  wire [EL_RSM_ENTRY_IDX_W-1:0] rel_index = lowest(rel_mask);
  wire [EL_RSM_ENTRY_IDX_W-1:0] ovl_index = lowest(ovl_mask);
  wire [EL_RSM_ENTRIES-1:0] rel_rest = rel_mask & ~(8'd1 << rel_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_on      <= 1'b0;
      scan_index   <= {EL_RSM_ENTRY_IDX_W{1'b0}};
      keep_index   <= {EL_RSM_ENTRY_IDX_W{1'b0}};
      take_count   <= {(EL_RSM_ENTRY_IDX_W + 1) {1'b0}};
      rel_mask     <= {EL_RSM_ENTRIES{1'b0}};
      ovl_mask     <= {EL_RSM_ENTRIES{1'b0}};
      before_mask  <= {EL_RSM_ENTRIES{1'b0}};
      full         <= 1'b0;
      all_held     <= 1'b0;
      trim_any     <= 1'b0;
      split_any    <= 1'b0;
      fin_conflict <= 1'b0;
      dir_count    <= {EL_AUX_COUNT_W{1'b0}};
      dir_low      <= 32'd0;
    end else if (eval) begin
      before_mask  <= entry_before_s1;
      ovl_mask     <= entry_overlap_s1;
      full         <= &entry_valid_s1;
      all_held     <= (cmd_bytes || cmd_fin) && !cover_lead[31];
      trim_any     <= |entry_later_s1;
      split_any    <= |entry_inside_s1;
      fin_conflict <= |entry_past_fin_s1;
    end else if (scan_start) begin
      scan_on    <= 1'b1;
      take_count <= {(EL_RSM_ENTRY_IDX_W + 1) {1'b0}};
      scan_index <= {EL_RSM_ENTRY_IDX_W{1'b0}};
      keep_index <= {EL_RSM_ENTRY_IDX_W{1'b0}};
      rel_mask   <= {EL_RSM_ENTRIES{1'b0}};
      ovl_mask   <= {EL_RSM_ENTRIES{1'b0}};
      dir_count  <= {EL_AUX_COUNT_W{1'b0}};
      dir_low    <= 32'd0;
    end else if (scan_on) begin
      scan_index <= scan_index + 1'b1;
      if (scan_index == {EL_RSM_ENTRY_IDX_W{1'b1}}) begin
        scan_on <= 1'b0;
      end
      if (scan_take) begin
        rel_mask[scan_index] <= 1'b1;
        take_count <= take_count + 1'b1;
      end else if (scan_same) begin
        dir_count <= dir_count + 1'b1;
        if (dir_count == {EL_AUX_COUNT_W{1'b0}}) begin
          dir_low <= scan_seq;
        end
      end
      if (scan_keep) begin
        keep_index <= keep_index + 1'b1;
      end
    end else if (rel_clear) begin
      rel_mask <= rel_rest;
    end else if (ovl_clear) begin
      ovl_mask <= ovl_mask & ~(8'd1 << ovl_index);
    end
  end

  // Bytes of a kept conflicting segment before the held entry it runs into
  wire [EL_RSM_ENTRY_IDX_W-1:0] later_index = lowest(entry_later_s1);
  wire [EL_LEN_W-1:0] later_seq =
      list_record[later_index*EL_RSM_ENTRY_W+EL_RSM_ENT_SEQ_LSB+:EL_LEN_W];
  wire [EL_LEN_W-1:0] later_lead = later_seq - cmd_seq[EL_LEN_W-1:0];

  always @(posedge clk) begin
    if (eval) begin
      trim_plen <= later_lead[EL_LEN_W-1:0];
    end
  end

  // Scan entry, read a cycle ahead to keep the select of eight entries out
  // of the running end and the kept-entry writes. A record cleared as the
  // scan starts is read as empty.
  always @(posedge clk) begin
    if (scan_start) begin
      scan_word <= clear ? {EL_RSM_ENTRY_W{1'b0}} : list_record[0+:EL_RSM_ENTRY_W];
    end else if (scan_on) begin
      scan_word <= list_record[scan_next*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W];
    end
  end

  // Running end and kept entries
  always @(posedge clk) begin
    if (scan_start) begin
      scan_expect <= cmd_seq;
      kept_record <= {EL_RSM_LIST_W{1'b0}};
    end else if (scan_on) begin
      if (scan_reach && !scan_grow[31]) begin
        scan_expect <= scan_end;
      end
      if (scan_keep) begin
        kept_record[keep_index*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W] <= scan_word;
      end
    end
  end

  // Record load
  always @(posedge clk) begin
    if (clear) begin
      list_record <= {EL_RSM_LIST_W{1'b0}};
    end else if (load_valid) begin
      list_record[load_beat*EL_AXI_DATA_W+:EL_AXI_DATA_W] <= load_data;
    end
  end

  // ==========================================================================
  // Insert
  // ==========================================================================
  wire [EL_RSM_ENTRY_W-1:0] new_word = {
    cmd_seq,
    {(EL_RSM_ENT_SEQ_LSB - EL_RSM_ENT_FIN - 1) {1'b0}},
    insert_fin,
    1'b1,
    insert_plen,
    cmd_dir,
    insert_block
  };

  wire [EL_RSM_LIST_W-1:0] shifted_record = {
    list_record[EL_RSM_LIST_W-EL_RSM_ENTRY_W-1:0], {EL_RSM_ENTRY_W{1'b0}}
  };
  wire [EL_RSM_ENTRIES-1:0] before_prev = {before_mask[EL_RSM_ENTRIES-2:0], 1'b1};

  reg [EL_RSM_LIST_W-1:0] insert_record;
  integer insert_index;
  always @* begin
    for (insert_index = 0; insert_index < EL_RSM_ENTRIES; insert_index = insert_index + 1) begin
      if (before_mask[insert_index]) begin
        insert_record[insert_index*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W] =
            list_record[insert_index*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W];
      end else if (before_prev[insert_index]) begin
        insert_record[insert_index*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W] = new_word;
      end else begin
        insert_record[insert_index*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W] =
            shifted_record[insert_index*EL_RSM_ENTRY_W+:EL_RSM_ENTRY_W];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign scan_busy = scan_on || scan_start;
  assign rel_any = |rel_mask;
  assign rel_last = (rel_rest == {EL_RSM_ENTRIES{1'b0}});
  assign rel_block = list_record[rel_index*EL_RSM_ENTRY_W+EL_RSM_ENT_BLOCK_LSB+:EL_RSM_ENT_BLOCK_W];
  assign rel_seq = list_record[rel_index*EL_RSM_ENTRY_W+EL_RSM_ENT_SEQ_LSB+:32];
  assign rel_plen = list_record[rel_index*EL_RSM_ENTRY_W+EL_RSM_ENT_LEN_LSB+:EL_LEN_W];
  assign rel_fin = list_record[rel_index*EL_RSM_ENTRY_W+EL_RSM_ENT_FIN];
  assign ovl_any = |ovl_mask;
  assign ovl_block = list_record[ovl_index*EL_RSM_ENTRY_W+EL_RSM_ENT_BLOCK_LSB+:EL_RSM_ENT_BLOCK_W];
  assign ovl_seq = list_record[ovl_index*EL_RSM_ENTRY_W+EL_RSM_ENT_SEQ_LSB+:32];
  assign ovl_plen = list_record[ovl_index*EL_RSM_ENTRY_W+EL_RSM_ENT_LEN_LSB+:EL_LEN_W];
  assign out_record = out_insert ? insert_record : kept_record;

endmodule
