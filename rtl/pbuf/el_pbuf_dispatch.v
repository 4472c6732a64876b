// ============================================================================
// el_pbuf_dispatch.v : frame information table and release dispatch
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_dispatch (
    input  wire                    clk,
    input  wire                    rst_n,
    // finished frames
    input  wire                    prs_fin_valid,
    output wire                    prs_fin_ready,
    input  wire [EL_PBUF_FN_W-1:0] prs_fin_frame,
    input  wire                    rsm_fin_valid,
    output wire                    rsm_fin_ready,
    input  wire [EL_PBUF_FN_W-1:0] rsm_fin_frame,
    // release decisions
    input  wire                    rel_valid,
    output wire                    rel_ready,
    input  wire [EL_PBUF_RL_W-1:0] rel,
    // jobs and unpins
    output wire                    egress_valid,
    input  wire                    egress_ready,
    output wire [EL_PBUF_JB_W-1:0] egress_job,
    output wire                    walk_valid,
    input  wire                    walk_ready,
    output wire [EL_PBUF_DJ_W-1:0] walk_job,
    output wire                    unpin_valid,
    input  wire                    unpin_ready,
    output wire [   EL_FLOW_W-1:0] unpin_flow,
    output wire                    drop_blocked,
    output wire                    busy
);

  // ==========================================================================
  // Frame information port: finishes first, then release reads
  // ==========================================================================
  wire [EL_PBUF_JOB_COUNT_W-1:0] disp_egress_count;
  wire [EL_PBUF_JOB_COUNT_W-1:0] disp_walk_count;
  wire [EL_PBUF_JOB_COUNT_W-1:0] disp_unpin_count;
  wire disp_egress_in_ready;
  wire disp_walk_in_ready;
  wire disp_unpin_in_ready;
  reg disp_valid_s1;
  reg [EL_PBUF_RL_W-1:0] disp_rel_s1;

  wire disp_room = disp_egress_in_ready && disp_walk_in_ready && disp_unpin_in_ready &&
      ({1'b0, disp_egress_count} + {{EL_PBUF_JOB_COUNT_W{1'b0}}, disp_valid_s1} <
      EL_PBUF_JOB_DEPTH[EL_PBUF_JOB_COUNT_W:0]) &&
      ({1'b0, disp_walk_count} + {{EL_PBUF_JOB_COUNT_W{1'b0}}, disp_valid_s1} <
      EL_PBUF_JOB_DEPTH[EL_PBUF_JOB_COUNT_W:0]) &&
      ({1'b0, disp_unpin_count} + {{EL_PBUF_JOB_COUNT_W{1'b0}}, disp_valid_s1} <
      EL_PBUF_JOB_DEPTH[EL_PBUF_JOB_COUNT_W:0]);
  wire disp_write = prs_fin_valid || rsm_fin_valid;
  wire disp_read = rel_valid && !disp_write && disp_room;
  wire [EL_PBUF_FN_W-1:0] disp_fin = prs_fin_valid ? prs_fin_frame : rsm_fin_frame;
  wire [EL_PBUF_FI_W-1:0] disp_info_s1;

  el_ram_sp #(
      .WIDTH(EL_PBUF_FI_W),
      .DEPTH(EL_CELLS)
  ) u_info (
      .clk(clk),
      .en(disp_write || disp_read),
      .we(disp_write),
      .addr (disp_write ? disp_fin[EL_PBUF_FN_PKT_LSB+:EL_PKT_ID_W] :
             rel[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W]),
      .wdata({disp_fin[EL_PBUF_FN_PORT_LSB+:EL_PORT_W], disp_fin[EL_PBUF_FN_LEN_LSB+:EL_LEN_W]}),
      .rdata(disp_info_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s1 <= 1'b0;
      disp_rel_s1   <= {EL_PBUF_RL_W{1'b0}};
    end else begin
      disp_valid_s1 <= disp_read;
      if (disp_read) begin
        disp_rel_s1 <= rel;
      end
    end
  end

  // ==========================================================================
  // Job and unpin queues
  // ==========================================================================
  wire [EL_PBUF_JB_W-1:0] disp_job_s1 = {
    disp_info_s1[EL_PBUF_FI_PORT_LSB+:EL_PORT_W],
    disp_info_s1[EL_PBUF_FI_LEN_LSB+:EL_LEN_W],
    disp_rel_s1[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W]
  };
  wire disp_fwd_s1 = disp_rel_s1[EL_PBUF_RL_FWD];

  el_fifo #(
      .WIDTH(EL_PBUF_JB_W),
      .DEPTH(EL_PBUF_JOB_DEPTH)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_valid_s1 && disp_fwd_s1),
      .in_ready (disp_egress_in_ready),
      .in_data  (disp_job_s1),
      .out_valid(egress_valid),
      .out_ready(egress_ready),
      .out_data (egress_job),
      .count    (disp_egress_count)
  );

  el_fifo #(
      .WIDTH(EL_PBUF_DJ_W),
      .DEPTH(EL_PBUF_JOB_DEPTH)
  ) u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_valid_s1 && !disp_fwd_s1),
      .in_ready (disp_walk_in_ready),
      .in_data  (disp_job_s1[EL_PBUF_DJ_W-1:0]),
      .out_valid(walk_valid),
      .out_ready(walk_ready),
      .out_data (walk_job),
      .count    (disp_walk_count)
  );

  el_fifo #(
      .WIDTH(EL_FLOW_W),
      .DEPTH(EL_PBUF_JOB_DEPTH)
  ) u_unpin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_valid_s1 && disp_rel_s1[EL_PBUF_RL_UNPIN]),
      .in_ready (disp_unpin_in_ready),
      .in_data  (disp_rel_s1[EL_PBUF_RL_FLOW_LSB+:EL_FLOW_W]),
      .out_valid(unpin_valid),
      .out_ready(unpin_ready),
      .out_data (unpin_flow),
      .count    (disp_unpin_count)
  );

  assign prs_fin_ready = 1'b1;
  assign rsm_fin_ready = !prs_fin_valid;
  assign rel_ready = disp_read;
  assign drop_blocked = disp_valid_s1 && disp_rel_s1[EL_PBUF_RL_BLOCKED];
  assign busy          = disp_valid_s1 || (disp_egress_count != 0) || (disp_walk_count != 0) ||
      (disp_unpin_count != 0);

endmodule
