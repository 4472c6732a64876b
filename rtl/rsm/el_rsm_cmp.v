// ============================================================================
// el_rsm_cmp.v : overlap compare against held blocks
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm_cmp (
    input wire clk,
    input wire rst_n,

    input wire [EL_AXI_ADDR_W-1:0] cfg_block_base,

    // frame of the command, loaded word by word
    input wire                 load_start,
    input wire                 load_valid,
    input wire [EL_WORD_W-1:0] load_data,

    // segment of the command
    input wire [        31:0] seg_seq,
    input wire [EL_LEN_W-1:0] seg_plen,
    input wire [EL_OFF_W-1:0] seg_poff,

    // one overlapping held entry
    input  wire                          start,
    input  wire [EL_RSM_ENT_BLOCK_W-1:0] ent_block,
    input  wire [                  31:0] ent_seq,
    input  wire [          EL_LEN_W-1:0] ent_plen,
    output wire                          busy,
    output reg                           differ,
    output reg                           failed,

    // DRAM reads of the held block
    output wire                     rq_valid,
    input  wire                     rq_ready,
    output wire [EL_AXI_ADDR_W-1:0] rq_addr,
    output wire [ EL_AXI_LEN_W-1:0] rq_len,
    input  wire                     rd_valid,
    input  wire [ EL_AXI_TAG_W-1:0] rd_tag,
    input  wire [EL_AXI_DATA_W-1:0] rd_data,
    input  wire                     rd_error
);

  localparam integer WIDX_W = EL_RSM_FRAME_IDX_W;
  localparam integer BYTE_W = EL_RSM_GRANULE_LSB;
  localparam [WIDX_W:0] BURST_WORDS = EL_RSM_BURST[WIDX_W:0];
  localparam [BYTE_W-1:0] HDR_BYTES = EL_WORD_BYTES[BYTE_W-1:0];

  reg [EL_RSM_CMP_STATE_W-1:0] state;

  // ==========================================================================
  // Frame store: even and odd words, so two neighbours read in one cycle
  // ==========================================================================
  reg [WIDX_W-1:0] load_index;
  wire [WIDX_W-1:0] read_word;
  wire read_valid;
  // Words j and j + 1: the even one is the later when j is odd
  wire [WIDX_W-2:0] even_addr = read_word[WIDX_W-1:1] + {{(WIDX_W - 2) {1'b0}}, read_word[0]};
  wire [WIDX_W-2:0] odd_addr = read_word[WIDX_W-1:1];
  wire [EL_WORD_W-1:0] even_data;
  wire [EL_WORD_W-1:0] odd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_index <= {WIDX_W{1'b0}};
    end else if (load_start) begin
      load_index <= {WIDX_W{1'b0}};
    end else if (load_valid) begin
      load_index <= load_index + 1'b1;
    end
  end

  el_ram_1r1w #(
      .WIDTH(EL_WORD_W),
      .DEPTH(32)
  ) u_even (
      .clk  (clk),
      .re   (read_valid),
      .raddr(even_addr),
      .rdata(even_data),
      .we   (load_valid && !load_index[0]),
      .waddr(load_index[WIDX_W-1:1]),
      .wdata(load_data)
  );

  el_ram_1r1w #(
      .WIDTH(EL_WORD_W),
      .DEPTH(32)
  ) u_odd (
      .clk  (clk),
      .re   (read_valid),
      .raddr(odd_addr),
      .rdata(odd_data),
      .we   (load_valid && load_index[0]),
      .waddr(load_index[WIDX_W-1:1]),
      .wdata(load_data)
  );

  // ==========================================================================
  // Overlap of the entry with the segment
  // ==========================================================================
  // Offsets below are payload offsets of the first common byte; only the
  // signs of the serial differences and their low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] seg_end = seg_seq + {{(32 - EL_LEN_W) {1'b0}}, seg_plen};
  wire [31:0] ent_end = ent_seq + {{(32 - EL_LEN_W) {1'b0}}, ent_plen};
  wire [31:0] start_lead = seg_seq - ent_seq;
  wire [31:0] end_lead = seg_end - ent_end;
  wire [31:0] first_seq = start_lead[31] ? ent_seq : seg_seq;
  wire [31:0] last_seq = end_lead[31] ? seg_end : ent_end;
  wire [31:0] common = last_seq - first_seq;
  wire [31:0] ent_skip = first_seq - ent_seq;
  wire [31:0] seg_skip = first_seq - seg_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [BYTE_W-1:0] held_skip;
  reg [BYTE_W-1:0] frame_skip;
  reg [BYTE_W-1:0] common_len;
  reg [EL_RSM_GRANULE_W-1:0] block_granule;
  reg [BYTE_W-1:0] held_first;
  reg [BYTE_W-1:0] held_last;
  reg [BYTE_W-1:0] shift;

  // BLOCK_BASE is 4 KiB aligned, so only the granule bits are added
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_base = ^cfg_block_base[EL_RSM_GRANULE_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire hdr_beat = (state == EL_RSM_CMP_HDR_WAIT) && rd_valid && (rd_tag == EL_RSM_TAG_BLOCK);
  wire [EL_OFF_W-1:0] held_poff = rd_data[EL_RSM_HDR_POFF_LSB+:EL_OFF_W];
  wire [BYTE_W-1:0] held_at = HDR_BYTES + held_poff + held_skip;
  wire [BYTE_W-1:0] frame_at = seg_poff + frame_skip;

  always @(posedge clk) begin
    if (start) begin
      held_skip <= ent_skip[BYTE_W-1:0];
      frame_skip <= seg_skip[BYTE_W-1:0];
      common_len <= common[BYTE_W-1:0];
      block_granule <= cfg_block_base[EL_AXI_ADDR_W-1:EL_RSM_GRANULE_LSB] +
          {{(EL_RSM_GRANULE_W - EL_RSM_ENT_BLOCK_W) {1'b0}}, ent_block};
    end
    if (hdr_beat) begin
      held_first <= held_at;
      shift      <= held_at - frame_at;
    end
    if (state == EL_RSM_CMP_CALC) begin
      held_last <= held_first + common_len - 1'b1;
    end
  end

  // ==========================================================================
  // Held block reads
  // ==========================================================================
  reg [WIDX_W:0] req_word;
  reg [WIDX_W:0] rcv_word;
  wire [WIDX_W:0] first_word = {1'b0, held_first[BYTE_W-1:5]};
  wire [WIDX_W:0] end_word = {1'b0, held_last[BYTE_W-1:5]} + 1'b1;
  wire [WIDX_W:0] req_rest = end_word - req_word;
  wire [WIDX_W:0] req_len = (req_rest > BURST_WORDS) ? BURST_WORDS : req_rest;
  wire run_req = (state == EL_RSM_CMP_RUN) && (req_word != end_word);
  wire run_beat = (state == EL_RSM_CMP_RUN) && rd_valid && (rd_tag == EL_RSM_TAG_BLOCK);

  wire [EL_AXI_ADDR_W-1:0] block_addr = {block_granule, {EL_RSM_GRANULE_LSB{1'b0}}};
  wire [WIDX_W-1:0] addr_word = (state == EL_RSM_CMP_RUN) ? req_word[WIDX_W-1:0] : {WIDX_W{1'b0}};

  assign rq_valid = (state == EL_RSM_CMP_HDR_REQ) || run_req;
  assign rq_addr = block_addr | {{(EL_AXI_ADDR_W - WIDX_W - 5) {1'b0}}, addr_word, 5'd0};
  assign rq_len   = (state == EL_RSM_CMP_RUN) ? {{(EL_AXI_LEN_W - WIDX_W - 1) {1'b0}}, req_len - 1'b1} :
      {EL_AXI_LEN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= EL_RSM_CMP_IDLE;
      req_word <= {(WIDX_W + 1) {1'b0}};
      rcv_word <= {(WIDX_W + 1) {1'b0}};
    end else begin
      case (state)
        EL_RSM_CMP_IDLE: begin
          if (start) begin
            state <= EL_RSM_CMP_HDR_REQ;
          end
        end
        EL_RSM_CMP_HDR_REQ: begin
          if (rq_ready) begin
            state <= EL_RSM_CMP_HDR_WAIT;
          end
        end
        EL_RSM_CMP_HDR_WAIT: begin
          // A failed header gives no payload offset, so no word is read
          if (hdr_beat) begin
            state <= rd_error ? EL_RSM_CMP_IDLE : EL_RSM_CMP_CALC;
          end
        end
        EL_RSM_CMP_CALC: begin
          req_word <= first_word;
          rcv_word <= first_word;
          state    <= EL_RSM_CMP_RUN;
        end
        default: begin
          if (run_req && rq_ready) begin
            req_word <= req_word + req_len;
          end
          if (run_beat) begin
            rcv_word <= rcv_word + 1'b1;
            if (rcv_word + 1'b1 == end_word) begin
              state <= EL_RSM_CMP_IDLE;
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Compare pipeline
  // ==========================================================================
  // The frame byte under byte 0 of held word j is at 32j minus the shift.
  wire [BYTE_W-1:0] frame_byte = {rcv_word[WIDX_W-1:0], 5'd0} - shift;
  wire [4:0] low_byte = (rcv_word == first_word) ? held_first[4:0] : 5'd0;
  wire [4:0] high_byte = (rcv_word + 1'b1 == end_word) ? held_last[4:0] : 5'd31;

  reg [EL_WORD_BYTES-1:0] beat_mask;
  integer mask_index;
  always @* begin
    for (mask_index = 0; mask_index < EL_WORD_BYTES; mask_index = mask_index + 1) begin
      beat_mask[mask_index] = (mask_index[4:0] >= low_byte) && (mask_index[4:0] <= high_byte);
    end
  end

  assign read_valid = run_beat;
  assign read_word  = frame_byte[BYTE_W-1:5];

  reg                     cmp_valid;
  reg [    EL_WORD_W-1:0] cmp_held;
  reg [EL_WORD_BYTES-1:0] cmp_mask;
  reg [              4:0] cmp_shift;
  reg                     cmp_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid <= 1'b0;
    end else begin
      cmp_valid <= run_beat;
    end
  end

  always @(posedge clk) begin
    if (run_beat) begin
      cmp_held  <= rd_data;
      cmp_mask  <= beat_mask;
      cmp_shift <= frame_byte[4:0];
      cmp_odd   <= frame_byte[5];
    end
  end

  wire [2*EL_WORD_W-1:0] frame_pair = cmp_odd ? {even_data, odd_data} : {odd_data, even_data};
  // The upper half is shifted out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*EL_WORD_W-1:0] frame_shifted = frame_pair >> {cmp_shift, 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EL_WORD_W-1:0] frame_bytes = frame_shifted[EL_WORD_W-1:0];

  reg [EL_WORD_BYTES-1:0] byte_differ;
  integer byte_index;
  always @* begin
    for (byte_index = 0; byte_index < EL_WORD_BYTES; byte_index = byte_index + 1) begin
      byte_differ[byte_index] = cmp_mask[byte_index] &&
          (frame_bytes[byte_index*8+:8] != cmp_held[byte_index*8+:8]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ <= 1'b0;
    end else if (load_start) begin
      differ <= 1'b0;
    end else if (cmp_valid && (|byte_differ)) begin
      differ <= 1'b1;
    end
  end

  // Read errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= 1'b0;
    end else if (load_start) begin
      failed <= 1'b0;
    end else if ((hdr_beat || run_beat) && rd_error) begin
      failed <= 1'b1;
    end
  end

  assign busy = (state != EL_RSM_CMP_IDLE) || start || cmp_valid;

endmodule
