// ============================================================================
// el_pbuf_walk.v : cell chain walker for dropped frames
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_walk (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 job_valid,
    output wire                 job_ready,
    input  wire [EL_CELL_W-1:0] job_cell,
    input  wire [ EL_LEN_W-1:0] job_len,
    output wire                 req_valid,
    output wire [EL_CELL_W-1:0] req_cell,
    input  wire                 req_grant,
    input  wire [EL_CELL_W-1:0] link_rdata,
    output wire                 free_valid,
    input  wire                 free_ready,
    output wire [EL_CELL_W-1:0] free_cell,
    output wire                 busy
);

  reg [EL_PBUF_WALK_W-1:0] walk_state;
  reg [EL_CELL_W-1:0] walk_cell;
  reg [EL_CELL_W-1:0] walk_next;
  reg [EL_PBUF_CELL_CNT_W-1:0] walk_left;

  // Cells of the frame: ceil(len / 64)
  wire [EL_PBUF_CELL_CNT_W-1:0] walk_cells = job_len[EL_LEN_W-1:6] +
      {{(EL_PBUF_CELL_CNT_W - 1) {1'b0}}, (job_len[5:0] != 6'd0)};
  wire walk_last = (walk_left == EL_PBUF_ONE_CELL);
  wire walk_start = (walk_state == EL_PBUF_WALK_IDLE) && job_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= EL_PBUF_WALK_IDLE;
      walk_cell  <= {EL_CELL_W{1'b0}};
      walk_next  <= {EL_CELL_W{1'b0}};
      walk_left  <= {EL_PBUF_CELL_CNT_W{1'b0}};
    end else begin
      case (walk_state)
        EL_PBUF_WALK_IDLE: begin
          if (job_valid) begin
            walk_cell  <= job_cell;
            walk_left  <= walk_cells;
            walk_state <= (walk_cells == EL_PBUF_ONE_CELL) ? EL_PBUF_WALK_FREE : EL_PBUF_WALK_READ;
          end
        end
        EL_PBUF_WALK_READ: begin
          if (req_grant) begin
            walk_state <= EL_PBUF_WALK_LINK;
          end
        end
        EL_PBUF_WALK_LINK: begin
          walk_next  <= link_rdata;
          walk_state <= EL_PBUF_WALK_FREE;
        end
        default: begin
          if (free_ready) begin
            walk_cell <= walk_next;
            walk_left <= walk_left - 1'b1;
            if (walk_last) begin
              walk_state <= EL_PBUF_WALK_IDLE;
            end else if (walk_left == EL_PBUF_TWO_CELLS) begin
              walk_state <= EL_PBUF_WALK_FREE;
            end else begin
              walk_state <= EL_PBUF_WALK_READ;
            end
          end
        end
      endcase
    end
  end

  assign job_ready  = walk_start;
  assign req_valid  = (walk_state == EL_PBUF_WALK_READ);
  assign req_cell   = walk_cell;
  assign free_valid = (walk_state == EL_PBUF_WALK_FREE);
  assign free_cell  = walk_cell;
  assign busy       = (walk_state != EL_PBUF_WALK_IDLE);

endmodule
