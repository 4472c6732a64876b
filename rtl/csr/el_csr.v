// ============================================================================
// el_csr.v : APB registers, timers, initialization and counters
// ============================================================================

`include "el_defs.vh"
`include "el_csr_defs.vh"
`include "el_regs.vh"

module el_csr (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire                     apb_psel,
    input  wire                     apb_penable,
    input  wire                     apb_pwrite,
    input  wire [EL_APB_ADDR_W-1:0] apb_paddr,
    input  wire [EL_APB_DATA_W-1:0] apb_pwdata,
    input  wire [              3:0] apb_pstrb,
    input  wire [              2:0] apb_pprot,
    output wire                     apb_pready,
    output wire [EL_APB_DATA_W-1:0] apb_prdata,
    output wire                     apb_pslverr,
    output wire                     irq,

    // event ring
    input  wire                  evq_irq_set,
    input  wire [          19:0] evq_ring_head,
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,

    // rule DMA reads
    output wire                     axi_arvalid,
    input  wire                     axi_arready,
    output wire [ EL_AXI_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,
    input  wire                     axi_rvalid,
    output wire                     axi_rready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_rtag,
    input  wire [EL_AXI_DATA_W-1:0] axi_rdata,
    input  wire [              1:0] axi_rresp,
    input  wire                     axi_rlast,
    input  wire                     axi_err_valid,
    input  wire [              2:0] axi_err_client,
    input  wire                     axi_err_write,

    // rule load
    output wire                      dfa_rld_valid,
    input  wire                      dfa_rld_ready,
    output wire                      dfa_rld_target,
    output wire [      EL_GEN_W-1:0] dfa_rld_gen,
    output wire [  EL_DFA_IDX_W-1:0] dfa_rld_dfa,
    output wire [EL_RULE_ADDR_W-1:0] dfa_rld_addr,
    output wire [     EL_WORD_W-1:0] dfa_rld_data,
    output wire                      act_ald_valid,
    input  wire                      act_ald_ready,
    output wire [      EL_GEN_W-1:0] act_ald_gen,
    output wire [               5:0] act_ald_addr,
    output wire [     EL_WORD_W-1:0] act_ald_data,

    // configuration
    output wire                     cfg_ingress_open,
    output wire                     cfg_parse_err_fwd,
    output wire                     cfg_table_full_drop,
    output wire [              1:0] cfg_untracked,
    output wire                     cfg_hold_drop,
    output wire                     cfg_evasion_fwd,
    output wire [    EL_SEED_W-1:0] cfg_hash_seed,
    output wire [             31:0] cfg_hold_window,
    output wire [    EL_TIME_W-1:0] cfg_hold_timeout,
    output wire [    EL_TIME_W-1:0] cfg_idle_timeout,
    output wire [             15:0] cfg_sweep_rate,
    output wire [EL_AXI_ADDR_W-1:0] cfg_sig_base,
    output wire [EL_AXI_ADDR_W-1:0] cfg_slot_base,
    output wire [EL_AXI_ADDR_W-1:0] cfg_list_base,
    output wire [EL_AXI_ADDR_W-1:0] cfg_block_base,
    output wire [EL_AXI_ADDR_W-1:0] cfg_stack_base,
    output wire [   EL_BLOCK_W-1:0] cfg_blocks,
    output wire [EL_AXI_ADDR_W-1:0] cfg_ring_base,
    output wire [              4:0] cfg_ring_size_log2,
    output wire [             19:0] cfg_ring_tail,
    output wire [             19:0] cfg_irq_threshold,
    output wire [             15:0] cfg_irq_holdoff,
    output reg                      tick,
    output reg  [    EL_TIME_W-1:0] now,
    output reg                      init_start,
    input  wire                     ftbl_init_done,
    input  wire                     rsm_init_done,

    // rule generations
    output wire [EL_GEN_W-1:0] cur_gen,
    output wire [         5:0] gen_ndfa,
    output wire [         1:0] gen_drain,
    output wire [         1:0] gen_live,
    input  wire [         1:0] gen_busy,
    input  wire                tcp_gen_inc_valid,
    input  wire [EL_GEN_W-1:0] tcp_gen_inc_gen,
    input  wire                tcp_gen_dec_valid,
    input  wire [EL_GEN_W-1:0] tcp_gen_dec_gen,
    input  wire [         1:0] tcp_gen_queued,
    input  wire                ftbl_gen_dec_valid,
    input  wire [EL_GEN_W-1:0] ftbl_gen_dec_gen,

    // counters and status
    input wire [EL_CNT_N*2-1:0] cnt_add,
    input wire [  EL_LEN_W-1:0] cnt_rx_bytes,
    input wire [  EL_LEN_W-1:0] cnt_tx_bytes,
    input wire [           4:0] cnt_scan_bytes,
    input wire [           9:0] unit_idle
);

  // ==========================================================================
  // APB access
  // ==========================================================================
  // Every transfer takes one wait state: the access cycle registers the
  // read data and the next cycle completes.
  reg csr_ready_s1;
  wire csr_access = apb_psel && apb_penable && !csr_ready_s1;
  wire csr_write = csr_access && apb_pwrite;
  wire csr_read = csr_access && !apb_pwrite;
  wire [31:0] csr_wmask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [11:0] csr_addr = {apb_paddr[11:2], 2'b00};
  wire csr_is_counter = (csr_addr[11:8] == 4'h1);

  // protection bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  wire csr_unused = ^{apb_pprot, apb_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] csr_merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      csr_merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // ==========================================================================
  // Read-write registers
  // ==========================================================================
  reg  [ 1:0] reg_ctrl;
  reg  [ 5:0] reg_policy;
  reg  [31:0] reg_seed_lo;
  reg  [31:0] reg_seed_hi;
  reg  [31:0] reg_hold_window;
  reg  [31:0] reg_hold_timeout;
  reg  [31:0] reg_idle_timeout;
  reg  [15:0] reg_tick_div;
  reg  [15:0] reg_sweep_rate;
  reg  [31:0] reg_sig_lo;
  reg  [ 7:0] reg_sig_hi;
  reg  [31:0] reg_slot_lo;
  reg  [ 7:0] reg_slot_hi;
  reg  [31:0] reg_list_lo;
  reg  [ 7:0] reg_list_hi;
  reg  [31:0] reg_block_lo;
  reg  [ 7:0] reg_block_hi;
  reg  [31:0] reg_stack_lo;
  reg  [ 7:0] reg_stack_hi;
  reg  [19:0] reg_blocks;
  reg  [31:0] reg_ring_lo;
  reg  [ 7:0] reg_ring_hi;
  reg  [ 4:0] reg_ring_log2;
  reg  [19:0] reg_ring_tail;
  reg  [19:0] reg_irq_threshold;
  reg  [15:0] reg_irq_holdoff;
  reg  [ 1:0] reg_irq_mask;
  reg  [31:0] reg_rule_src_lo;
  reg  [ 7:0] reg_rule_src_hi;
  reg         reg_rule_replace;

  wire [31:0] csr_wdata = apb_pwdata;
  wire [31:0] csr_wmerged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ctrl          <= 2'd0;
      reg_policy        <= 6'd0;
      reg_seed_lo       <= EL_RST_HASH_SEED_LO;
      reg_seed_hi       <= EL_RST_HASH_SEED_HI;
      reg_hold_window   <= EL_RST_HOLD_WINDOW;
      reg_hold_timeout  <= EL_RST_HOLD_TIMEOUT;
      reg_idle_timeout  <= EL_RST_IDLE_TIMEOUT;
      reg_tick_div      <= EL_RST_TICK_DIV[15:0];
      reg_sweep_rate    <= EL_RST_SWEEP_RATE[15:0];
      reg_sig_lo        <= 32'd0;
      reg_sig_hi        <= 8'd0;
      reg_slot_lo       <= 32'd0;
      reg_slot_hi       <= 8'd0;
      reg_list_lo       <= 32'd0;
      reg_list_hi       <= 8'd0;
      reg_block_lo      <= 32'd0;
      reg_block_hi      <= 8'd0;
      reg_stack_lo      <= 32'd0;
      reg_stack_hi      <= 8'd0;
      reg_blocks        <= EL_RST_BLOCKS[19:0];
      reg_ring_lo       <= 32'd0;
      reg_ring_hi       <= 8'd0;
      reg_ring_log2     <= EL_RST_RING_SIZE_LOG2[4:0];
      reg_ring_tail     <= 20'd0;
      reg_irq_threshold <= EL_RST_IRQ_THRESHOLD[19:0];
      reg_irq_holdoff   <= EL_RST_IRQ_HOLDOFF[15:0];
      reg_irq_mask      <= 2'd0;
      reg_rule_src_lo   <= 32'd0;
      reg_rule_src_hi   <= 8'd0;
      reg_rule_replace  <= 1'b0;
    end else if (csr_write) begin
      case (csr_addr)
        EL_REG_CTRL:           reg_ctrl <= csr_wmerged[1:0];
        EL_REG_POLICY:         reg_policy <= csr_wmerged[5:0];
        EL_REG_HASH_SEED_LO:   reg_seed_lo <= csr_wmerged;
        EL_REG_HASH_SEED_HI:   reg_seed_hi <= csr_wmerged;
        EL_REG_HOLD_WINDOW:    reg_hold_window <= csr_wmerged;
        EL_REG_HOLD_TIMEOUT:   reg_hold_timeout <= csr_wmerged;
        EL_REG_IDLE_TIMEOUT:   reg_idle_timeout <= csr_wmerged;
        EL_REG_TICK_DIV:       reg_tick_div <= csr_wmerged[15:0];
        EL_REG_SWEEP_RATE:     reg_sweep_rate <= csr_wmerged[15:0];
        EL_REG_SIG_BASE_LO:    reg_sig_lo <= {csr_wmerged[31:12], 12'd0};
        EL_REG_SIG_BASE_HI:    reg_sig_hi <= csr_wmerged[7:0];
        EL_REG_SLOT_BASE_LO:   reg_slot_lo <= {csr_wmerged[31:12], 12'd0};
        EL_REG_SLOT_BASE_HI:   reg_slot_hi <= csr_wmerged[7:0];
        EL_REG_LIST_BASE_LO:   reg_list_lo <= {csr_wmerged[31:12], 12'd0};
        EL_REG_LIST_BASE_HI:   reg_list_hi <= csr_wmerged[7:0];
        EL_REG_BLOCK_BASE_LO:  reg_block_lo <= {csr_wmerged[31:12], 12'd0};
        EL_REG_BLOCK_BASE_HI:  reg_block_hi <= csr_wmerged[7:0];
        EL_REG_STACK_BASE_LO:  reg_stack_lo <= {csr_wmerged[31:12], 12'd0};
        EL_REG_STACK_BASE_HI:  reg_stack_hi <= csr_wmerged[7:0];
        EL_REG_BLOCKS:         reg_blocks <= csr_wmerged[19:0];
        EL_REG_RING_BASE_LO:   reg_ring_lo <= {csr_wmerged[31:12], 12'd0};
        EL_REG_RING_BASE_HI:   reg_ring_hi <= csr_wmerged[7:0];
        EL_REG_RING_SIZE_LOG2: reg_ring_log2 <= csr_wmerged[4:0];
        EL_REG_RING_TAIL:      reg_ring_tail <= csr_wmerged[19:0];
        EL_REG_IRQ_THRESHOLD:  reg_irq_threshold <= csr_wmerged[19:0];
        EL_REG_IRQ_HOLDOFF:    reg_irq_holdoff <= csr_wmerged[15:0];
        EL_REG_IRQ_MASK:       reg_irq_mask <= csr_wmerged[1:0];
        EL_REG_RULE_SRC_LO:    reg_rule_src_lo <= {csr_wmerged[31:5], 5'd0};
        EL_REG_RULE_SRC_HI:    reg_rule_src_hi <= csr_wmerged[7:0];
        EL_REG_RULE_CTRL: begin
          if (apb_pstrb[0]) reg_rule_replace <= csr_wdata[EL_FLD_RULE_CTRL_REPLACE];
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Initialization and ingress
  // ==========================================================================
  reg  [1:0] csr_init_state;
  reg        csr_ftbl_done;
  reg        csr_rsm_done;
  wire       csr_enable = reg_ctrl[EL_FLD_CTRL_ENABLE];
  wire       csr_quiesce = reg_ctrl[EL_FLD_CTRL_QUIESCE];
  wire       csr_ready = (csr_init_state == EL_CSR_INIT_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_init_state <= EL_CSR_INIT_OFF;
      csr_ftbl_done  <= 1'b0;
      csr_rsm_done   <= 1'b0;
      init_start     <= 1'b0;
    end else begin
      init_start <= 1'b0;
      case (csr_init_state)
        EL_CSR_INIT_OFF: begin
          if (csr_enable) begin
            csr_init_state <= EL_CSR_INIT_BUSY;
            init_start     <= 1'b1;
          end
        end
        EL_CSR_INIT_BUSY: begin
          if (ftbl_init_done) csr_ftbl_done <= 1'b1;
          if (rsm_init_done) csr_rsm_done <= 1'b1;
          if ((csr_ftbl_done || ftbl_init_done) && (csr_rsm_done || rsm_init_done)) begin
            csr_init_state <= EL_CSR_INIT_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign cfg_ingress_open = csr_ready && !csr_quiesce;

  // ==========================================================================
  // Timers
  // ==========================================================================
  reg [15:0] csr_tick_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tick_count <= 16'd0;
      tick           <= 1'b0;
      now            <= {EL_TIME_W{1'b0}};
    end else begin
      tick <= 1'b0;
      if (csr_tick_count + 1'b1 >= reg_tick_div) begin
        csr_tick_count <= 16'd0;
        tick           <= 1'b1;
        now            <= now + 1'b1;
      end else begin
        csr_tick_count <= csr_tick_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Errors and interrupt
  // ==========================================================================
  reg  [1:0] csr_err_status;
  reg  [2:0] csr_err_client;
  reg  [1:0] csr_irq_status;
  wire       csr_err_clear = csr_write && (csr_addr == EL_REG_ERR_STATUS) && apb_pstrb[0];
  wire       csr_irq_clear = csr_write && (csr_addr == EL_REG_IRQ_STATUS) && apb_pstrb[0];
  wire [1:0] csr_err_set = axi_err_valid ? (axi_err_write ? 2'b10 : 2'b01) : 2'b00;
  wire [1:0] csr_err_kept = csr_err_status & ~(csr_err_clear ? csr_wdata[1:0] : 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_status <= 2'b00;
      csr_err_client <= 3'd0;
      csr_irq_status <= 2'b00;
    end else begin
      csr_err_status <= csr_err_kept | csr_err_set;
      if (axi_err_valid && (csr_err_kept == 2'b00)) csr_err_client <= axi_err_client;
      csr_irq_status <= (csr_irq_status & ~(csr_irq_clear ? csr_wdata[1:0] : 2'b00)) |
                        {|csr_err_set, evq_irq_set};
    end
  end

  assign irq = |(csr_irq_status & reg_irq_mask);

  // ==========================================================================
  // Live flows per generation
  // ==========================================================================
  reg [31:0] csr_gen_flows[0:1];

  genvar gi;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_gen_flows
      wire [1:0] csr_flow_up = {1'b0, tcp_gen_inc_valid && (tcp_gen_inc_gen == gi)};
      wire [1:0] csr_flow_down = {1'b0, tcp_gen_dec_valid && (tcp_gen_dec_gen == gi)} +
                                 {1'b0, ftbl_gen_dec_valid && (ftbl_gen_dec_gen == gi)};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_gen_flows[gi] <= 32'd0;
        end else begin
          csr_gen_flows[gi] <= csr_gen_flows[gi] + {30'd0, csr_flow_up} - {30'd0, csr_flow_down};
        end
      end
    end
  endgenerate

  // A flow leaves the count when el_tcp queues its last record, and its
  // last range can still wait in el_tcp_out. The slot stays live until that
  // range has gone to el_disp, which then reports it in gen_busy.
  assign gen_live = {csr_gen_flows[1] != 32'd0, csr_gen_flows[0] != 32'd0} | tcp_gen_queued;

  // ==========================================================================
  // Rule DMA
  // ==========================================================================
  wire [1:0] gen_valid;
  wire [5:0] dma_gen_ndfa;

  // a slot without a loaded rule set has no DFA to run
  assign gen_ndfa = {
    gen_valid[1] ? dma_gen_ndfa[5:3] : 3'd0, gen_valid[0] ? dma_gen_ndfa[2:0] : 3'd0
  };
  wire       dma_start = csr_write && (csr_addr == EL_REG_RULE_CTRL) && apb_pstrb[0] &&
                         csr_wdata[EL_FLD_RULE_CTRL_START];
  wire dma_busy;
  wire dma_done_set;
  wire dma_error_set;
  reg [1:0] csr_rule_status;
  // BUSY stays set until DONE or ERROR is visible
  wire rule_busy = dma_busy || dma_done_set || dma_error_set;
  wire csr_rule_clear = csr_write && (csr_addr == EL_REG_RULE_STATUS) && apb_pstrb[0];

  el_csr_dma u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (dma_start && !rule_busy),
      .replace       (reg_rule_replace),
      .src           ({reg_rule_src_hi, reg_rule_src_lo}),
      .busy          (dma_busy),
      .done_set      (dma_done_set),
      .error_set     (dma_error_set),
      .cur_gen       (cur_gen),
      .gen_valid     (gen_valid),
      .gen_ndfa      (dma_gen_ndfa),
      .gen_drain     (gen_drain),
      .gen_busy      (gen_busy),
      .gen_live      (gen_live),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_artag     (axi_artag),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
      .axi_rtag      (axi_rtag),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .dfa_rld_valid (dfa_rld_valid),
      .dfa_rld_ready (dfa_rld_ready),
      .dfa_rld_target(dfa_rld_target),
      .dfa_rld_gen   (dfa_rld_gen),
      .dfa_rld_dfa   (dfa_rld_dfa),
      .dfa_rld_addr  (dfa_rld_addr),
      .dfa_rld_data  (dfa_rld_data),
      .act_ald_valid (act_ald_valid),
      .act_ald_ready (act_ald_ready),
      .act_ald_gen   (act_ald_gen),
      .act_ald_addr  (act_ald_addr),
      .act_ald_data  (act_ald_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rule_status <= 2'b00;
    end else begin
      csr_rule_status <= (csr_rule_status & ~(csr_rule_clear ? csr_wdata[2:1] : 2'b00)) |
                         {dma_error_set, dma_done_set};
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // A finished load and an error response each write a record. Errors that
  // arrive while an error record waits for the ring share one further
  // record, which names the first of them. An error of the ring's own writes
  // writes no record, so that a ring that cannot be written does not feed
  // itself with records.
  reg                  csr_ev_valid;
  reg [EL_EVENT_W-1:0] csr_ev_data;
  reg                  csr_err_wait;
  reg [           2:0] csr_err_wait_client;
  wire                 csr_err_event = axi_err_valid && (axi_err_client != EL_AXI_CLIENT_EVQ[2:0]);
  wire                 csr_ev_load = !csr_ev_valid || evq_ready;
  wire                 csr_ev_error = csr_err_wait || csr_err_event;
  wire [           2:0] csr_ev_client = csr_err_wait ? csr_err_wait_client : axi_err_client;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ev_valid        <= 1'b0;
      csr_ev_data         <= {EL_EVENT_W{1'b0}};
      csr_err_wait        <= 1'b0;
      csr_err_wait_client <= 3'd0;
    end else begin
      if (csr_ev_load) begin
        csr_ev_valid <= dma_done_set || csr_ev_error;
        csr_ev_data  <= {EL_EVENT_W{1'b0}};
        if (dma_done_set) begin
          csr_ev_data[EL_EV_TYPE_LSB+:8] <= EL_EVT_RULE_LOADED;
          csr_ev_data[EL_EV_FLAGS_LSB+EL_EVF_GEN] <= cur_gen;
        end else begin
          csr_ev_data[EL_EV_TYPE_LSB+:8] <= EL_EVT_AXI_ERROR;
          csr_ev_data[EL_EV_AUX_LSB+:3]  <= csr_ev_client;
        end
      end
      if (csr_ev_load && !dma_done_set) begin
        csr_err_wait <= 1'b0;
      end else if (csr_err_event && !csr_err_wait) begin
        csr_err_wait        <= 1'b1;
        csr_err_wait_client <= axi_err_client;
      end
    end
  end

  assign evq_valid = csr_ev_valid;
  assign evq_event = csr_ev_data;

  // ==========================================================================
  // Counters
  // ==========================================================================
  wire [EL_CNT_N*16-1:0] csr_cnt_wide;
  wire [   EL_CNT_N-1:0] csr_cnt_sel;
  wire [           31:0] csr_cnt_rdata;
  wire                   csr_rx_frame = cnt_add[EL_CNT_RX_FRAMES*2];
  wire                   csr_tx_frame = cnt_add[EL_CNT_TX_FRAMES*2];

  generate
    for (gi = 0; gi < EL_CNT_N; gi = gi + 1) begin : g_wide
      if (gi == EL_CNT_RX_BYTES) begin : g_rx
        assign csr_cnt_wide[gi*16+:16] = csr_rx_frame ? {4'd0, cnt_rx_bytes} : 16'd0;
        assign csr_cnt_sel[gi] = 1'b1;
      end else if (gi == EL_CNT_TX_BYTES) begin : g_tx
        assign csr_cnt_wide[gi*16+:16] = csr_tx_frame ? {4'd0, cnt_tx_bytes} : 16'd0;
        assign csr_cnt_sel[gi] = 1'b1;
      end else if (gi == EL_CNT_SCAN_BYTES) begin : g_scan
        assign csr_cnt_wide[gi*16+:16] = {11'd0, cnt_scan_bytes};
        assign csr_cnt_sel[gi] = 1'b1;
      end else begin : g_plain
        assign csr_cnt_wide[gi*16+:16] = 16'd0;
        assign csr_cnt_sel[gi] = 1'b0;
      end
    end
  endgenerate

  el_csr_cnt #(
      .COUNTERS(EL_CNT_N)
  ) u_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .add     (cnt_add),
      .add_wide(csr_cnt_wide),
      .wide_sel(csr_cnt_sel),
      .rd_valid(csr_read && csr_is_counter),
      .rd_index(csr_addr[7:3]),
      .rd_high (csr_addr[2]),
      .rd_data (csr_cnt_rdata)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg  [31:0] csr_rdata_s1;
  reg         csr_slverr_s1;
  reg         csr_counter_s1;
  reg  [31:0] csr_rvalue;
  reg         csr_known;
  wire        csr_idle = csr_quiesce && (&unit_idle) && !dma_busy;

  always @(*) begin
    csr_known  = 1'b1;
    csr_rvalue = 32'd0;
    case (csr_addr)
      EL_REG_ID: csr_rvalue = EL_RST_ID;
      EL_REG_VERSION: csr_rvalue = EL_RST_VERSION;
      EL_REG_CTRL: csr_rvalue = {30'd0, reg_ctrl};
      EL_REG_STATUS: csr_rvalue = {29'd0, csr_init_state == EL_CSR_INIT_BUSY, csr_idle, csr_ready};
      EL_REG_POLICY: csr_rvalue = {26'd0, reg_policy};
      EL_REG_HASH_SEED_LO: csr_rvalue = reg_seed_lo;
      EL_REG_HASH_SEED_HI: csr_rvalue = reg_seed_hi;
      EL_REG_HOLD_WINDOW: csr_rvalue = reg_hold_window;
      EL_REG_HOLD_TIMEOUT: csr_rvalue = reg_hold_timeout;
      EL_REG_IDLE_TIMEOUT: csr_rvalue = reg_idle_timeout;
      EL_REG_TICK_DIV: csr_rvalue = {16'd0, reg_tick_div};
      EL_REG_SWEEP_RATE: csr_rvalue = {16'd0, reg_sweep_rate};
      EL_REG_SIG_BASE_LO: csr_rvalue = reg_sig_lo;
      EL_REG_SIG_BASE_HI: csr_rvalue = {24'd0, reg_sig_hi};
      EL_REG_SLOT_BASE_LO: csr_rvalue = reg_slot_lo;
      EL_REG_SLOT_BASE_HI: csr_rvalue = {24'd0, reg_slot_hi};
      EL_REG_LIST_BASE_LO: csr_rvalue = reg_list_lo;
      EL_REG_LIST_BASE_HI: csr_rvalue = {24'd0, reg_list_hi};
      EL_REG_BLOCK_BASE_LO: csr_rvalue = reg_block_lo;
      EL_REG_BLOCK_BASE_HI: csr_rvalue = {24'd0, reg_block_hi};
      EL_REG_STACK_BASE_LO: csr_rvalue = reg_stack_lo;
      EL_REG_STACK_BASE_HI: csr_rvalue = {24'd0, reg_stack_hi};
      EL_REG_BLOCKS: csr_rvalue = {12'd0, reg_blocks};
      EL_REG_RING_BASE_LO: csr_rvalue = reg_ring_lo;
      EL_REG_RING_BASE_HI: csr_rvalue = {24'd0, reg_ring_hi};
      EL_REG_RING_SIZE_LOG2: csr_rvalue = {27'd0, reg_ring_log2};
      EL_REG_RING_HEAD: csr_rvalue = {12'd0, evq_ring_head};
      EL_REG_RING_TAIL: csr_rvalue = {12'd0, reg_ring_tail};
      EL_REG_IRQ_THRESHOLD: csr_rvalue = {12'd0, reg_irq_threshold};
      EL_REG_IRQ_HOLDOFF: csr_rvalue = {16'd0, reg_irq_holdoff};
      EL_REG_IRQ_STATUS: csr_rvalue = {30'd0, csr_irq_status};
      EL_REG_IRQ_MASK: csr_rvalue = {30'd0, reg_irq_mask};
      EL_REG_RULE_SRC_LO: csr_rvalue = reg_rule_src_lo;
      EL_REG_RULE_SRC_HI: csr_rvalue = {24'd0, reg_rule_src_hi};
      EL_REG_RULE_CTRL: csr_rvalue = {30'd0, reg_rule_replace, 1'b0};
      EL_REG_RULE_STATUS:
      csr_rvalue = {22'd0, gen_valid, 3'd0, cur_gen, 1'b0, csr_rule_status, rule_busy};
      EL_REG_GEN_FLOWS0: csr_rvalue = csr_gen_flows[0];
      EL_REG_GEN_FLOWS1: csr_rvalue = csr_gen_flows[1];
      EL_REG_ERR_STATUS: csr_rvalue = {30'd0, csr_err_status};
      EL_REG_ERR_ADDR_CLIENT: csr_rvalue = {29'd0, csr_err_client};
      default: csr_known = csr_is_counter;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_s1   <= 1'b0;
      csr_rdata_s1   <= 32'd0;
      csr_slverr_s1  <= 1'b0;
      csr_counter_s1 <= 1'b0;
    end else begin
      csr_ready_s1   <= csr_access;
      csr_slverr_s1  <= csr_access && !csr_known;
      csr_counter_s1 <= csr_read && csr_is_counter;
      csr_rdata_s1   <= csr_read ? csr_rvalue : 32'd0;
    end
  end

  assign csr_wmerged         = csr_merge(csr_rvalue, csr_wdata, csr_wmask);

  assign apb_pready          = csr_ready_s1;
  assign apb_prdata          = csr_counter_s1 ? csr_cnt_rdata : csr_rdata_s1;
  assign apb_pslverr         = csr_slverr_s1;

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  assign cfg_parse_err_fwd   = reg_policy[EL_FLD_POLICY_PARSE_ERR_FWD];
  assign cfg_table_full_drop = reg_policy[EL_FLD_POLICY_TABLE_FULL_DROP];
  assign cfg_untracked       = reg_policy[EL_FLD_POLICY_UNTRACKED+:2];
  assign cfg_hold_drop       = reg_policy[EL_FLD_POLICY_HOLD_DROP];
  assign cfg_evasion_fwd     = reg_policy[EL_FLD_POLICY_EVASION_FWD];
  assign cfg_hash_seed       = {reg_seed_hi, reg_seed_lo};
  assign cfg_hold_window     = reg_hold_window;
  assign cfg_hold_timeout    = reg_hold_timeout;
  assign cfg_idle_timeout    = reg_idle_timeout;
  assign cfg_sweep_rate      = reg_sweep_rate;
  assign cfg_sig_base        = {reg_sig_hi, reg_sig_lo};
  assign cfg_slot_base       = {reg_slot_hi, reg_slot_lo};
  assign cfg_list_base       = {reg_list_hi, reg_list_lo};
  assign cfg_block_base      = {reg_block_hi, reg_block_lo};
  assign cfg_stack_base      = {reg_stack_hi, reg_stack_lo};
  assign cfg_blocks          = (reg_blocks > 20'd32768) ? 20'd32768 : reg_blocks;
  assign cfg_ring_base       = {reg_ring_hi, reg_ring_lo};
  assign cfg_ring_size_log2  = reg_ring_log2;
  assign cfg_ring_tail       = reg_ring_tail;
  assign cfg_irq_threshold   = reg_irq_threshold;
  assign cfg_irq_holdoff     = reg_irq_holdoff;

endmodule
