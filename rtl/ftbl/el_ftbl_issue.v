// ============================================================================
// el_ftbl_issue.v : flow table DRAM address issue and table clear
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

module el_ftbl_issue #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    // operation fields, one slice per operation
    input wire [EL_FT_OPS*EL_FT_PHASE_W-1:0] op_phase,
    input wire [            EL_FT_OPS*2-1:0] op_kind,
    input wire [    EL_FT_OPS*EL_SLOT_W-1:0] op_slot,
    input wire [      EL_FT_OPS*EL_FP_W-1:0] op_fp,
    input wire [            EL_FT_OPS*8-1:0] op_age,
    input wire [              EL_FT_OPS-1:0] op_gen,
    input wire [              EL_FT_OPS-1:0] op_held,
    input wire [              EL_FT_OPS-1:0] op_drop,
    input wire [              EL_FT_OPS-1:0] op_waiting,
    input wire [  EL_FT_OPS*EL_BUCKET_W-1:0] lock_bucket1,
    input wire [  EL_FT_OPS*EL_BUCKET_W-1:0] lock_bucket2,

    // issued addresses, one bit per operation
    output wire [EL_FT_OPS-1:0] ar_take,
    output wire [EL_FT_OPS-1:0] aw_take,

    // kick-out engine requests
    input  wire [  EL_FT_OP_W-1:0] kick_op,
    input  wire                    kick_ar_request,
    input  wire                    kick_ar_block,
    input  wire [            31:0] kick_ar_offset,
    input  wire [EL_AXI_LEN_W-1:0] kick_ar_len,
    output wire                    kick_ar_taken,
    input  wire                    kick_aw_request,
    input  wire                    kick_aw_block,
    input  wire [            31:0] kick_aw_offset,
    input  wire [EL_AXI_LEN_W-1:0] kick_aw_len,
    input  wire [  EL_FT_WD_W-1:0] kick_aw_desc,
    input  wire [ EL_BUCKET_W-1:0] kick_aw_bucket,
    output wire                    kick_aw_taken,

    // signature block written other than by an insert
    output wire                   change_valid,
    output wire [EL_BUCKET_W-1:0] change_bucket,

    // write data descriptors
    output wire                  desc_valid,
    input  wire                  desc_ready,
    input  wire                  desc_room,
    output wire [EL_FT_WD_W-1:0] desc,
    input  wire                  wdata_idle,

    // table clear
    input  wire init_start,
    output wire init_done,
    output wire clear_active,
    output wire table_ready,

    // DRAM client address channels
    output wire                     axi_awvalid,
    input  wire                     axi_awready,
    output wire [ EL_AXI_FT_TAG_W-1:0] axi_awtag,
    output wire [EL_AXI_ADDR_W-1:0] axi_awaddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_awlen,
    input  wire                     axi_bvalid,
    output wire                     axi_arvalid,
    input  wire                     axi_arready,
    output wire [ EL_AXI_FT_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,

    input wire [EL_AXI_ADDR_W-1:0] cfg_sig_base,
    input wire [EL_AXI_ADDR_W-1:0] cfg_slot_base
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer OPS = EL_FT_OPS;
  localparam integer OP_W = EL_FT_OP_W;
  localparam integer BW = EL_BUCKET_W;
  localparam integer PW = EL_FT_PHASE_W;
  localparam integer CLEAR_BURSTS = (1 << (FLOWS_LOG2 - 1)) / EL_FT_CLEAR_BEATS;
  localparam integer CLEAR_W = FLOWS_LOG2;

  localparam [31:0] CLEAR_COUNT = CLEAR_BURSTS;
  localparam [31:0] CLEAR_BEATS_LESS = EL_FT_CLEAR_BEATS - 1;
  localparam [FLOWS_LOG2-1:0] CLEAR_LAST = CLEAR_COUNT[FLOWS_LOG2-1:0];
  localparam [EL_AXI_LEN_W-1:0] CLEAR_LEN = CLEAR_BEATS_LESS[EL_AXI_LEN_W-1:0];

  function automatic [PW-1:0] phase_of(input [OP_W-1:0] op);
    phase_of = op_phase[op*PW+:PW];
  endfunction

  function automatic [EL_SLOT_W-1:0] slot_of(input [OP_W-1:0] op);
    slot_of = op_slot[op*EL_SLOT_W+:EL_SLOT_W];
  endfunction

  function automatic [BW-1:0] first_bucket(input [OP_W-1:0] op);
    first_bucket = lock_bucket1[op*BW+:BW];
  endfunction

  function automatic [BW-1:0] second_bucket(input [OP_W-1:0] op);
    second_bucket = lock_bucket2[op*BW+:BW];
  endfunction

  // Offsets within the signature and slot arrays
  function automatic [31:0] block_offset(input [BW-1:0] bucket);
    block_offset = {{(27 - BW) {1'b0}}, bucket, 5'd0};
  endfunction

  function automatic [31:0] slot_offset(input [EL_SLOT_W-1:0] slot);
    slot_offset = {{(25 - EL_SLOT_W) {1'b0}}, slot, 7'd0};
  endfunction

  // Base plus offset as a carry-select adder of 8-bit blocks: every block
  // adds with and without a carry in parallel, so the carry passes one
  // select per block instead of one full adder per bit.
  function automatic [EL_AXI_ADDR_W-1:0] base_plus(input [EL_AXI_ADDR_W-1:0] base,
                                                   input [31:0] offset);
    integer       block;
    reg           carry;
    reg     [7:0] base_part;
    reg     [7:0] offset_part;
    reg     [8:0] sum_without;
    // The low bit of the padded sum only carries the one in.
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [9:0] sum_with;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      base_plus = {EL_AXI_ADDR_W{1'b0}};
      carry     = 1'b0;
      for (block = 0; block < EL_AXI_ADDR_W / 8; block = block + 1) begin
        base_part   = base[block*8+:8];
        offset_part = (block < 4) ? offset[block*8+:8] : 8'd0;
        sum_without = {1'b0, base_part} + {1'b0, offset_part};
        sum_with    = {1'b0, base_part, 1'b1} + {1'b0, offset_part, 1'b1};
        base_plus[block*8+:8] = carry ? sum_with[8:1] : sum_without[7:0];
        carry = carry ? sum_with[9] : sum_without[8];
      end
    end
  endfunction

  // ==========================================================================
  // Read address issue
  // ==========================================================================
  reg     [          OPS-1:0] ar_request;
  wire    [          OPS-1:0] ar_grant;
  wire    [         OP_W-1:0] ar_op;
  wire                        ar_any;
  reg                         ar_valid_q;
  reg     [ EL_AXI_FT_TAG_W-1:0] ar_tag_q;
  reg     [EL_AXI_ADDR_W-1:0] ar_addr_q;
  reg     [ EL_AXI_LEN_W-1:0] ar_len_q;
  reg                         ar_pick_valid_q;
  reg     [ EL_AXI_FT_TAG_W-1:0] ar_pick_tag_q;
  reg                         ar_pick_block_q;
  reg     [             31:0] ar_pick_offset_q;
  reg     [ EL_AXI_LEN_W-1:0] ar_pick_len_q;
  integer                     ar_index;

  // An operation waiting for the locks of earlier ones issues nothing.
  always @(*) begin
    for (ar_index = 0; ar_index < OPS; ar_index = ar_index + 1) begin
      ar_request[ar_index] = !op_waiting[ar_index] &&
          (phase_of(ar_index[OP_W-1:0]) == EL_FT_SIG_FIRST || phase_of(ar_index[OP_W-1:0]) ==
           EL_FT_SIG_SECOND || phase_of(ar_index[OP_W-1:0]) == EL_FT_SLOT_READ ||
           phase_of(ar_index[OP_W-1:0]) == EL_FT_BLOCK_READ ||
           phase_of(ar_index[OP_W-1:0]) == EL_FT_KEY_READ);
    end
  end

  // The picked source waits one cycle in the pick register, where its base
  // is added, so the pick and the adder never share a cycle.
  wire ar_free = !ar_valid_q || axi_arready;
  wire ar_move = ar_pick_valid_q && ar_free;
  wire ar_pick_free = !ar_pick_valid_q || ar_free;
  wire ar_load = ar_pick_free && ar_any && !kick_ar_request;

  assign kick_ar_taken = ar_pick_free && kick_ar_request;
  assign ar_take       = ar_grant & {OPS{ar_load}};

  // Requests are registered. An operation leaves a request phase only when
  // its address is taken, so only the one taken in the last cycle is stale.
  reg [OPS-1:0] ar_request_q;
  reg [OPS-1:0] ar_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_request_q <= {OPS{1'b0}};
      ar_take_q    <= {OPS{1'b0}};
    end else begin
      ar_request_q <= ar_request;
      ar_take_q    <= ar_take;
    end
  end

  el_ftbl_pick u_ar_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ar_request_q & ~ar_take_q),
      .accept (ar_load),
      .any    (ar_any),
      .grant  (ar_grant),
      .index  (ar_op)
  );

  wire [PW-1:0] ar_phase = phase_of(ar_op);
  wire ar_op_slot = ar_phase == EL_FT_SLOT_READ || ar_phase == EL_FT_KEY_READ;
  wire [BW-1:0] ar_bucket = (ar_phase == EL_FT_SIG_SECOND) ? second_bucket(
      ar_op
  ) : first_bucket(
      ar_op
  );
  wire ar_block = kick_ar_request ? kick_ar_block : !ar_op_slot;
  wire [31:0] ar_offset = kick_ar_request ? kick_ar_offset : ar_op_slot ? slot_offset(
      slot_of(ar_op)
  ) : block_offset(
      ar_bucket
  );
  wire [EL_AXI_ADDR_W-1:0] ar_addr = base_plus(
      ar_pick_block_q ? cfg_sig_base : cfg_slot_base, ar_pick_offset_q
  );
  wire [ EL_AXI_LEN_W-1:0] ar_len = kick_ar_request ? kick_ar_len :
                                    (ar_phase == EL_FT_SLOT_READ) ? 8'd3 :
                                    (ar_phase == EL_FT_KEY_READ) ? 8'd1 : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pick_valid_q <= 1'b0;
      ar_valid_q      <= 1'b0;
    end else begin
      if (kick_ar_taken || ar_load) begin
        ar_pick_valid_q <= 1'b1;
      end else if (ar_move) begin
        ar_pick_valid_q <= 1'b0;
      end
      if (ar_move) begin
        ar_valid_q <= 1'b1;
      end else if (axi_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (kick_ar_taken || ar_load) begin
      ar_pick_tag_q    <= kick_ar_request ? kick_op : ar_op;
      ar_pick_block_q  <= ar_block;
      ar_pick_offset_q <= ar_offset;
      ar_pick_len_q    <= ar_len;
    end
    if (ar_move) begin
      ar_tag_q  <= ar_pick_tag_q;
      ar_addr_q <= ar_addr;
      ar_len_q  <= ar_pick_len_q;
    end
  end

  assign axi_arvalid = ar_valid_q;
  assign axi_artag   = ar_tag_q;
  assign axi_araddr  = ar_addr_q;
  assign axi_arlen   = ar_len_q;

  // ==========================================================================
  // Write address issue
  // ==========================================================================
  reg     [          OPS-1:0] aw_request;
  reg     [          OPS-1:0] aw_first;
  wire    [          OPS-1:0] aw_grant;
  reg                         aw_valid_q;
  reg     [ EL_AXI_FT_TAG_W-1:0] aw_tag_q;
  reg     [EL_AXI_ADDR_W-1:0] aw_addr_q;
  reg     [ EL_AXI_LEN_W-1:0] aw_len_q;
  reg     [   EL_FT_WD_W-1:0] aw_desc_q;
  reg                         aw_pick_valid_q;
  reg     [ EL_AXI_FT_TAG_W-1:0] aw_pick_tag_q;
  reg                         aw_pick_block_q;
  reg     [             31:0] aw_pick_offset_q;
  reg     [ EL_AXI_LEN_W-1:0] aw_pick_len_q;
  reg     [   EL_FT_WD_W-1:0] aw_pick_desc_q;
  reg                         clear_active_q;
  reg     [      CLEAR_W-1:0] clear_issued_q;
  wire                        clear_all_issued = clear_issued_q == CLEAR_LAST;
  integer                     aw_index;

  always @(*) begin
    for (aw_index = 0; aw_index < OPS; aw_index = aw_index + 1) begin
      aw_request[aw_index] = !op_waiting[aw_index] &&
          (phase_of(aw_index[OP_W-1:0]) == EL_FT_INSERT_SLOT || phase_of(aw_index[OP_W-1:0]) ==
           EL_FT_INSERT_SIG || phase_of(aw_index[OP_W-1:0]) == EL_FT_CTX_WRITE ||
           phase_of(aw_index[OP_W-1:0]) == EL_FT_BLOCK_WRITE);
      aw_first[aw_index] = phase_of(aw_index[OP_W-1:0]) == EL_FT_INSERT_SIG ||
          phase_of(aw_index[OP_W-1:0]) == EL_FT_BLOCK_WRITE ||
          phase_of(aw_index[OP_W-1:0]) == EL_FT_CTX_WRITE;
    end
  end

  // Write data may follow its address only after the arbiter took it, so the
  // descriptor enters the data queue at the handshake. A new address enters
  // as the old one is taken if the queue has room for both. As for reads,
  // the picked source waits one cycle in the pick register for its base.
  wire            aw_move = aw_pick_valid_q && (aw_valid_q ? axi_awready && desc_room : desc_ready);
  wire            aw_pick_free = !aw_pick_valid_q || aw_move;
  wire            clear_issue = clear_active_q && !clear_all_issued && aw_pick_free;

  wire [OP_W-1:0] aw_op;
  wire            aw_any;
  wire            aw_load = aw_pick_free && aw_any && !clear_active_q && !kick_aw_request;

  assign kick_aw_taken = aw_pick_free && kick_aw_request;
  assign aw_take       = aw_grant & {OPS{aw_load}};

  // Write-backs and the last write of an operation go ahead of the slot
  // write of an insert. The write channel runs nearly full with new flows,
  // and this order frees the operations closest to their end first.
  reg  [OPS-1:0] aw_request_q;
  reg  [OPS-1:0] aw_first_q;
  reg  [OPS-1:0] aw_take_q;
  wire [OPS-1:0] aw_open = aw_request_q & ~aw_take_q;
  wire [OPS-1:0] aw_open_first = aw_open & aw_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_request_q <= {OPS{1'b0}};
      aw_first_q  <= {OPS{1'b0}};
      aw_take_q    <= {OPS{1'b0}};
    end else begin
      aw_request_q <= aw_request;
      aw_first_q  <= aw_first;
      aw_take_q    <= aw_take;
    end
  end

  el_ftbl_pick u_aw_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request((|aw_open_first) ? aw_open_first : aw_open),
      .accept (aw_load),
      .any    (aw_any),
      .grant  (aw_grant),
      .index  (aw_op)
  );

  // signature block of the written entry
  wire [          PW-1:0] aw_phase = phase_of(aw_op);
  wire [   EL_SLOT_W-1:0] aw_slot = slot_of(aw_op);
  wire [          BW-1:0] aw_bucket = aw_slot[EL_SLOT_W-1:2];
  wire [             1:0] aw_kind = op_kind[aw_op*2+:2];
  reg  [            31:0] aw_offset;
  reg                     aw_block;
  reg  [EL_AXI_LEN_W-1:0] aw_len;
  reg  [  EL_FT_WD_W-1:0] aw_desc;
  reg  [            63:0] new_entry;

  always @(*) begin
    new_entry = 64'd0;
    new_entry[EL_SIGE_VALID] = 1'b1;
    new_entry[EL_SIGE_FP_LSB+:EL_FP_W] = op_fp[aw_op*EL_FP_W+:EL_FP_W];
    new_entry[EL_SIGE_AGE_LSB+:EL_SIGE_AGE_W] = op_age[aw_op*8+:8];
    new_entry[EL_SIGE_GEN_LSB] = op_gen[aw_op];
    new_entry[EL_SIGE_HELD] = op_held[aw_op];
    new_entry[EL_SIGE_WRITTEN] = aw_kind == EL_FT_KIND_WRITE && !op_drop[aw_op];

    aw_desc = {EL_FT_WD_W{1'b0}};
    aw_desc[EL_FT_WD_OP_LSB+:OP_W] = aw_op;
    aw_desc[EL_FT_WD_ENTRY_LSB+:2] = aw_slot[1:0];
    aw_desc[EL_FT_WD_VALUE_LSB+:64] = new_entry;
    aw_desc[EL_FT_WD_SELECT_LSB] = aw_bucket != first_bucket(aw_op);
    case (aw_phase)
      EL_FT_INSERT_SLOT: begin
        // Key half alone. el_fcache installs the new flow dirty, so its
        // first write-back writes the context half.
        aw_block = 1'b0;
        aw_offset = slot_offset(aw_slot);
        aw_len = 8'd1;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_KEY;
        aw_desc[EL_FT_WD_LEN_LSB+:4] = 4'd1;
      end
      EL_FT_INSERT_SIG: begin
        aw_block = 1'b1;
        aw_offset = block_offset(aw_bucket);
        aw_len = 8'd0;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_SIG;
        aw_desc[EL_FT_WD_MODE_LSB+:2] = EL_FT_SIG_SET;
      end
      EL_FT_CTX_WRITE: begin
        // the context half starts 64 bytes into the 128-byte slot
        aw_block = 1'b0;
        aw_offset = slot_offset(aw_slot) | 32'd64;
        aw_len = 8'd1;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_CTX;
        aw_desc[EL_FT_WD_LEN_LSB+:4] = 4'd1;
      end
      default: begin
        // write-back entry, or a clear by a delete, the sweep or a failed
        // insert
        aw_block = 1'b1;
        aw_offset = block_offset(aw_bucket);
        aw_len = 8'd0;
        aw_desc[EL_FT_WD_KIND_LSB+:2] = EL_FT_WRITE_SIG;
        aw_desc[EL_FT_WD_MODE_LSB+:2] = (aw_kind == EL_FT_KIND_WRITE) ? EL_FT_SIG_ENTRY
                                                                      : EL_FT_SIG_CLEAR;
      end
    endcase
  end

  // A write-back, a delete, an aging step, a clear after a failed insert or a
  // kick-out block write can open a slot or a victim.
  wire kick_block_write = kick_aw_desc[EL_FT_WD_KIND_LSB+:2] == EL_FT_WRITE_SIG;

  assign change_valid  = (kick_aw_taken && kick_block_write) || (aw_load && aw_phase == EL_FT_BLOCK_WRITE);
  assign change_bucket = kick_aw_taken ? kick_aw_bucket : aw_bucket;

  wire [EL_FT_WD_W-1:0] clear_desc = {
    1'b0, 64'd0, 4'd15, 1'b0, 2'd0, EL_FT_SIG_CLEAR, EL_FT_WRITE_ZERO, {OP_W{1'b0}}
  };
  wire [31:0] clear_offset = {{(32 - CLEAR_W) {1'b0}}, clear_issued_q} << 9;

  wire [EL_AXI_ADDR_W-1:0] aw_addr = base_plus(
      aw_pick_block_q ? cfg_sig_base : cfg_slot_base, aw_pick_offset_q
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pick_valid_q <= 1'b0;
      aw_valid_q      <= 1'b0;
    end else begin
      if (clear_issue || kick_aw_taken || aw_load) begin
        aw_pick_valid_q <= 1'b1;
      end else if (aw_move) begin
        aw_pick_valid_q <= 1'b0;
      end
      if (aw_move) begin
        aw_valid_q <= 1'b1;
      end else if (axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (clear_issue) begin
      aw_pick_block_q  <= 1'b1;
      aw_pick_offset_q <= clear_offset;
      aw_pick_desc_q   <= clear_desc;
      aw_pick_tag_q    <= {EL_AXI_FT_TAG_W{1'b0}};
      aw_pick_len_q    <= CLEAR_LEN;
    end else if (kick_aw_taken) begin
      aw_pick_block_q  <= kick_aw_block;
      aw_pick_offset_q <= kick_aw_offset;
      aw_pick_desc_q   <= kick_aw_desc;
      aw_pick_tag_q    <= kick_op;
      aw_pick_len_q    <= kick_aw_len;
    end else if (aw_load) begin
      aw_pick_block_q  <= aw_block;
      aw_pick_offset_q <= aw_offset;
      aw_pick_desc_q   <= aw_desc;
      aw_pick_tag_q    <= aw_op;
      aw_pick_len_q    <= aw_len;
    end
    if (aw_move) begin
      aw_addr_q <= aw_addr;
      aw_desc_q <= aw_pick_desc_q;
      aw_tag_q  <= aw_pick_tag_q;
      aw_len_q  <= aw_pick_len_q;
    end
  end

  assign axi_awvalid = aw_valid_q;
  assign axi_awtag   = aw_tag_q;
  assign axi_awaddr  = aw_addr_q;
  assign axi_awlen   = aw_len_q;
  assign desc_valid  = aw_valid_q && axi_awready;
  assign desc        = aw_desc_q;

  // ==========================================================================
  // Table clear
  // ==========================================================================
  // Clear writes are not checked for errors: a failed clear leaves entries
  // that the sweep later removes or that lookups find with a wrong key.
  reg               table_ready_q;
  reg               init_done_q;
  reg [CLEAR_W-1:0] clear_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q  <= 1'b0;
      table_ready_q   <= 1'b0;
      init_done_q     <= 1'b0;
      clear_issued_q  <= {CLEAR_W{1'b0}};
      clear_pending_q <= {CLEAR_W{1'b0}};
    end else begin
      init_done_q <= 1'b0;
      if (init_start && !clear_active_q) begin
        clear_active_q  <= 1'b1;
        table_ready_q   <= 1'b0;
        clear_issued_q  <= {CLEAR_W{1'b0}};
        clear_pending_q <= {CLEAR_W{1'b0}};
      end else if (clear_active_q) begin
        if (clear_issue) begin
          clear_issued_q <= clear_issued_q + 1'b1;
        end
        if (clear_issue && !axi_bvalid) begin
          clear_pending_q <= clear_pending_q + 1'b1;
        end else if (!clear_issue && axi_bvalid) begin
          clear_pending_q <= clear_pending_q - 1'b1;
        end
        if (clear_all_issued && clear_pending_q == {CLEAR_W{1'b0}} && wdata_idle && !aw_valid_q
            && !aw_pick_valid_q) begin
          clear_active_q <= 1'b0;
          table_ready_q  <= 1'b1;
          init_done_q    <= 1'b1;
        end
      end
    end
  end

  assign init_done    = init_done_q;
  assign clear_active = clear_active_q;
  assign table_ready  = table_ready_q;

endmodule
