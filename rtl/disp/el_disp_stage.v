// ============================================================================
// el_disp_stage.v : one engine's staged range and its jobs
// ============================================================================

`include "el_defs.vh"
`include "el_disp_defs.vh"

module el_disp_stage (
    input wire clk,
    input wire rst_n,

    // range queue
    output wire                 empty,
    input  wire                 take,
    input  wire [ DISP_Q_W-1:0] entry,
    output wire [EL_FLOW_W-1:0] flow,
    // a range is staged and its saved states are not yet in
    output wire                 unread,

    // context read
    output wire                      read_req,
    input  wire                      read_issue,
    input  wire                      read_return,
    input  wire [2*DISP_SAVED_W-1:0] read_saved,
    input  wire [2*DISP_IMAGE_W-1:0] gen_image,

    // leave records as they are taken
    input wire                    leave_valid,
    input wire [   EL_FLOW_W-1:0] leave_flow,
    input wire                    leave_dir,
    input wire [EL_DFA_IDX_W-1:0] leave_dfa,
    input wire [  EL_STATE_W-1:0] leave_state,
    input wire [    EL_GEN_W-1:0] leave_gen,
    input wire [  EL_EPOCH_W-1:0] leave_epoch,

    // leave waiting at the record port
    input  wire                    port_leave,
    input  wire [   EL_FLOW_W-1:0] port_flow,
    input  wire                    port_dir,
    input  wire [EL_DFA_IDX_W-1:0] port_dfa,
    output wire                    port_leave_taken,

    // engine job port
    output wire                job_valid,
    input  wire                job_ready,
    output wire [EL_JOB_W-1:0] job
);

  reg [DISP_STG_W-1:0] stg_state;
  reg [DISP_Q_W-1:0] stg_range;
  reg [4*EL_STATE_W-1:0] stg_states;
  reg [3:0] stg_svalid;
  reg [EL_DFA_IDX_W-1:0] stg_index;

  wire [EL_PKT_ID_W-1:0] stg_pkt = stg_range[DISP_Q_PKT_LSB+:EL_PKT_ID_W];
  wire [EL_FLOW_W-1:0] stg_flow = stg_range[DISP_Q_FLOW_LSB+:EL_FLOW_W];
  wire stg_dir = stg_range[DISP_Q_DIR_LSB];
  wire [EL_GEN_W-1:0] stg_gen = stg_range[DISP_Q_GEN_LSB+:EL_GEN_W];
  wire [EL_EPOCH_W-1:0] stg_epoch = stg_range[DISP_Q_EPOCH_LSB+:EL_EPOCH_W];
  wire stg_restart = stg_range[DISP_Q_RESTART_LSB];
  wire [2:0] stg_ndfa = stg_range[DISP_Q_NDFA_LSB+:3];
  wire [EL_JOB_TAG_W-1:0] stg_tag = stg_range[DISP_Q_TAG_LSB+:EL_JOB_TAG_W];

  wire entry_restart = entry[DISP_Q_RESTART_LSB];
  wire stg_ready = (stg_state == DISP_STG_READY);
  wire stg_last_job = ({1'b0, stg_index} + 3'd1 == stg_ndfa);

  // ==========================================================================
  // Saved states from the context
  // ==========================================================================
  // The saved states of a direction are used only when its tag byte names
  // the range's generation slot and the slot's current image number. Every
  // range runs a job on each DFA of its generation, so once a leave has
  // written the current number, each other stream of the direction has
  // either written its state under it too or is still in the engine, which
  // then starts the job from its own table.
  wire [DISP_SAVED_W-1:0] read_dir_saved = stg_dir ? read_saved[DISP_SAVED_W+:DISP_SAVED_W] :
                                                     read_saved[0+:DISP_SAVED_W];
  wire [7:0] read_tag = read_dir_saved[4*EL_STATE_W+:8];
  wire [DISP_IMAGE_W-1:0] read_image = gen_image[stg_gen*DISP_IMAGE_W+:DISP_IMAGE_W];
  wire read_tag_ok = read_tag[EL_STAG_VALID] && (read_tag[EL_STAG_GEN] == stg_gen[0]) &&
                     (read_tag[EL_STAG_IMAGE_LSB+:EL_STAG_IMAGE_W] == read_image);
  reg [4*EL_STATE_W-1:0] read_states;
  integer d;

  always @(*) begin
    for (d = 0; d < 4; d = d + 1) begin
      read_states[d*EL_STATE_W+:EL_STATE_W] = {
        {(EL_STATE_W - DISP_ADDR_W) {1'b0}}, read_dir_saved[d*EL_STATE_W+:DISP_ADDR_W]
      };
    end
  end

  // ==========================================================================
  // Leave patch
  // ==========================================================================
  // A leave taken while the range is staged replaces its stream's start
  // state. A state of another generation or epoch is not used.
  wire leave_hit = leave_valid && stg_ready && !stg_restart && (stg_flow == leave_flow) &&
                   (stg_dir == leave_dir);
  wire leave_ok = (stg_gen == leave_gen) && (stg_epoch == leave_epoch);

  assign port_leave_taken = stg_ready && job_ready && port_leave && (stg_flow == port_flow) &&
                            (stg_dir == port_dir) && (stg_index == port_dfa);

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_state <= DISP_STG_EMPTY;
      stg_index <= {EL_DFA_IDX_W{1'b0}};
    end else begin
      case (stg_state)
        DISP_STG_EMPTY: if (take) stg_state <= DISP_STG_LOAD;
        DISP_STG_LOAD:  stg_state <= entry_restart ? DISP_STG_READY : DISP_STG_READ;
        DISP_STG_READ:  if (read_issue) stg_state <= DISP_STG_WAIT;
        DISP_STG_WAIT:  if (read_return) stg_state <= DISP_STG_READY;
        default: begin
          if (job_ready) begin
            stg_index <= stg_last_job ? {EL_DFA_IDX_W{1'b0}} : stg_index + 1'b1;
            if (stg_last_job) stg_state <= DISP_STG_EMPTY;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (stg_state == DISP_STG_LOAD) begin
      stg_range  <= entry;
      stg_svalid <= 4'd0;
      stg_states <= {4 * EL_STATE_W{1'b0}};
    end
    if ((stg_state == DISP_STG_WAIT) && read_return) begin
      stg_states <= read_states;
      stg_svalid <= {4{read_tag_ok}};
    end
    if (leave_hit) begin
      stg_states[leave_dfa*EL_STATE_W+:EL_STATE_W] <= leave_ok ? leave_state : {EL_STATE_W{1'b0}};
      stg_svalid[leave_dfa] <= leave_ok;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign empty = (stg_state == DISP_STG_EMPTY);
  assign flow = stg_flow;
  assign unread = (stg_state != DISP_STG_EMPTY) && !stg_ready;
  assign read_req = (stg_state == DISP_STG_READ);
  assign job_valid = stg_ready;

  wire stg_job_svalid = stg_svalid[stg_index];

  assign job = {
    stg_tag,
    stg_job_svalid ? stg_states[stg_index*EL_STATE_W+:EL_STATE_W] : {EL_STATE_W{1'b0}},
    stg_job_svalid,
    stg_restart,
    stg_epoch,
    stg_gen,
    stg_range[DISP_Q_SOFF_LSB+:32],
    stg_range[DISP_Q_LEN_LSB+:EL_LEN_W],
    stg_range[DISP_Q_OFF_LSB+:EL_OFF_W],
    stg_index,
    stg_dir,
    stg_flow,
    stg_pkt
  };

endmodule
