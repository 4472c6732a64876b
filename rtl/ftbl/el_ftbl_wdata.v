// ============================================================================
// el_ftbl_wdata.v : write-data engine of the flow table
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_wdata (
    input wire clk,
    input wire rst_n,

    // descriptors in write-address order
    input  wire                  desc_valid,
    output wire                  desc_ready,
    output wire                  desc_room,
    input  wire [EL_FT_WD_W-1:0] desc,

    // operation data written at accept
    input wire                  key_we,
    input wire [EL_FT_OP_W-1:0] key_addr,
    input wire [  EL_KEY_W-1:0] key_data,
    input wire                  ctx_we,
    input wire [EL_FT_OP_W-1:0] ctx_addr,
    input wire [  EL_CTX_W-1:0] ctx_data,

    // signature blocks written by the read path
    input wire                     sig_we,
    input wire [     EL_FT_OP_W:0] sig_addr,
    input wire [EL_AXI_DATA_W-1:0] sig_data,

    // kick-out path blocks and the slot being moved
    input wire                     kick_block_we,
    input wire [ EL_FT_NODE_W-1:0] kick_block_addr,
    input wire                     kick_slot_we,
    input wire [              1:0] kick_slot_index,
    input wire [EL_AXI_DATA_W-1:0] kick_data,

    // write data channel
    output wire                     axi_wvalid,
    input  wire                     axi_wready,
    output wire [EL_AXI_DATA_W-1:0] axi_wdata,
    output wire [EL_AXI_STRB_W-1:0] axi_wstrb,
    output wire                     axi_wlast,

    output wire idle
);

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================
  wire                  queue_valid;
  wire                  queue_ready;
  wire [EL_FT_WD_W-1:0] queue_desc;
  wire [           2:0] queue_count;

  el_fifo #(
      .WIDTH(EL_FT_WD_W),
      .DEPTH(4)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_ready (desc_ready),
      .in_data  (desc),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_desc),
      .count    (queue_count)
  );

  // ==========================================================================
  // Engine state
  // ==========================================================================
  reg                      wd_active_q;
  reg  [              1:0] wd_kind;
  reg  [              1:0] wd_mode;
  reg  [              1:0] wd_entry;
  reg  [              3:0] wd_len;
  reg  [             63:0] wd_value;
  reg                      wd_kick;
  reg  [              3:0] wd_beat_q;
  reg  [EL_AXI_DATA_W-1:0] wd_data_q;
  reg  [EL_AXI_STRB_W-1:0] wd_strobe_q;
  reg                      wd_valid_q;
  wire                     wd_last = wd_beat_q == wd_len;
  wire                     wd_form = wd_active_q && (!wd_valid_q || axi_wready);

  assign queue_ready = !wd_active_q || (wd_form && wd_last);

  // ==========================================================================
  // Data memories
  // ==========================================================================
  wire                     read_enable = queue_valid && queue_ready;
  wire [   EL_FT_OP_W-1:0] read_op = queue_desc[EL_FT_WD_OP_LSB+:EL_FT_OP_W];
  wire [     EL_FT_OP_W:0] read_block = {read_op, queue_desc[EL_FT_WD_SELECT_LSB]};
  wire [     EL_KEY_W-1:0] key_word;
  wire [EL_AXI_DATA_W-1:0] ctx_low;
  wire [EL_AXI_DATA_W-1:0] ctx_high;
  wire [EL_AXI_DATA_W-1:0] sig_block;

  el_ram_1r1w #(
      .WIDTH(EL_KEY_W),
      .DEPTH(EL_FT_OPS)
  ) u_key (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_op),
      .rdata(key_word),
      .we   (key_we),
      .waddr(key_addr),
      .wdata(key_data)
  );

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(EL_FT_OPS)
  ) u_ctx_low (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_op),
      .rdata(ctx_low),
      .we   (ctx_we),
      .waddr(ctx_addr),
      .wdata(ctx_data[0+:EL_AXI_DATA_W])
  );

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(EL_FT_OPS)
  ) u_ctx_high (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_op),
      .rdata(ctx_high),
      .we   (ctx_we),
      .waddr(ctx_addr),
      .wdata(ctx_data[EL_AXI_DATA_W+:EL_AXI_DATA_W])
  );

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(2 * EL_FT_OPS)
  ) u_sig (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_block),
      .rdata(sig_block),
      .we   (sig_we),
      .waddr(sig_addr),
      .wdata(sig_data)
  );

  wire [EL_AXI_DATA_W-1:0] kick_block;
  reg  [EL_AXI_DATA_W-1:0] kick_slot_q[0:3];

  el_ram_1r1w #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(EL_FT_KICK_NODES)
  ) u_kick_block (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_op[EL_FT_NODE_W-1:0]),
      .rdata(kick_block),
      .we   (kick_block_we),
      .waddr(kick_block_addr),
      .wdata(kick_data)
  );

  always @(posedge clk) begin
    if (kick_slot_we) begin
      kick_slot_q[kick_slot_index] <= kick_data;
    end
  end

  // ==========================================================================
  // Beat data
  // ==========================================================================

  reg  [EL_AXI_DATA_W-1:0] beat_data;
  reg  [EL_AXI_STRB_W-1:0] beat_strobe;
  reg  [             63:0] new_entry;

  wire [EL_AXI_DATA_W-1:0] base_block = wd_kick ? kick_block : sig_block;

  always @(*) begin
    new_entry   = (wd_mode == EL_FT_SIG_CLEAR) ? 64'd0 : wd_value;

    beat_data   = {EL_AXI_DATA_W{1'b0}};
    beat_strobe = {EL_AXI_STRB_W{1'b1}};
    case (wd_kind)
      EL_FT_WRITE_KEY: begin
        if (wd_kick) begin
          beat_data = kick_slot_q[wd_beat_q[1:0]];
        end else if (wd_beat_q == 4'd0) begin
          beat_data = key_word[0+:EL_AXI_DATA_W];
        end else if (wd_beat_q == 4'd1) begin
          beat_data[0+:EL_KEY_W-EL_AXI_DATA_W] = key_word[EL_AXI_DATA_W+:EL_KEY_W-EL_AXI_DATA_W];
        end
      end
      EL_FT_WRITE_CTX: beat_data = (wd_beat_q == 4'd0) ? ctx_low : ctx_high;
      EL_FT_WRITE_SIG: begin
        // A write-back writes its own entry alone under its byte strobe, so
        // it needs no copy of the block.
        if (wd_mode == EL_FT_SIG_ENTRY) begin
          beat_data[wd_entry*64+:64] = new_entry;
          beat_strobe = {EL_AXI_STRB_W{1'b0}};
          beat_strobe[wd_entry*8+:8] = 8'hff;
        end else begin
          beat_data = base_block;
          beat_data[wd_entry*64+:64] = new_entry;
        end
      end
      default: beat_data = {EL_AXI_DATA_W{1'b0}};
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // The next descriptor is taken, and its data read, in the cycle in which
  // the last beat of the current one is formed, so bursts follow each other
  // without a gap. The read data holds until the next read, so every beat of
  // a descriptor is formed from the one read made when it was taken.
  reg wd_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_active_q <= 1'b0;
      wd_beat_q   <= 4'd0;
      wd_valid_q  <= 1'b0;
      wd_last_q   <= 1'b0;
      wd_kind     <= EL_FT_WRITE_ZERO;
      wd_mode     <= EL_FT_SIG_CLEAR;
      wd_entry    <= 2'd0;
      wd_len      <= 4'd0;
      wd_value    <= 64'd0;
      wd_kick     <= 1'b0;
    end else begin
      // beat formed or taken
      if (wd_form) begin
        wd_valid_q <= 1'b1;
        wd_last_q  <= wd_last;
        wd_beat_q  <= wd_beat_q + 4'd1;
        if (wd_last) wd_active_q <= 1'b0;
      end else if (axi_wready) begin
        wd_valid_q <= 1'b0;
      end

      // next descriptor
      if (read_enable) begin
        wd_kind     <= queue_desc[EL_FT_WD_KIND_LSB+:2];
        wd_mode     <= queue_desc[EL_FT_WD_MODE_LSB+:2];
        wd_entry    <= queue_desc[EL_FT_WD_ENTRY_LSB+:2];
        wd_len      <= queue_desc[EL_FT_WD_LEN_LSB+:4];
        wd_value    <= queue_desc[EL_FT_WD_VALUE_LSB+:64];
        wd_kick     <= queue_desc[EL_FT_WD_KICK_LSB];
        wd_beat_q   <= 4'd0;
        wd_active_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wd_form) begin
      wd_data_q   <= beat_data;
      wd_strobe_q <= beat_strobe;
    end
  end

  assign axi_wvalid = wd_valid_q;
  assign axi_wdata  = wd_data_q;
  assign axi_wstrb  = wd_strobe_q;
  assign axi_wlast  = wd_last_q;
  assign desc_room  = queue_count < 3'd3;
  assign idle       = !wd_active_q && !wd_valid_q && queue_count == 3'd0;

endmodule
