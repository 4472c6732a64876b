// ============================================================================
// el_tcp_hist.v : recent context writes by flow handle
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_hist (
    input wire clk,
    input wire rst_n,

    // lookup
    input  wire [EL_FLOW_W-1:0] look_flow,
    output reg                  look_hit,
    output reg  [EL_TCPV_W-1:0] look_view,

    // held counts and next sequence numbers for the admission check
    input  wire [EL_FLOW_W-1:0] check_flow,
    output reg                  check_hit,
    output reg  [          7:0] check_held,
    output reg  [         63:0] check_next,

    // update
    input wire                 write_valid,
    input wire [EL_FLOW_W-1:0] write_flow,
    input wire [EL_TCPV_W-1:0] write_view,

    // rule drop landed on el_act's context port
    input wire                     drop_valid,
    input wire [    EL_FLOW_W-1:0] drop_flow,
    input wire [EL_TCP_MARK_W-1:0] drop_mark,

    // flows that must stay resident
    input wire [          EL_TCP_PARKS-1:0] pin_valid,
    input wire [EL_TCP_PARKS*EL_FLOW_W-1:0] pin_flow
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  reg [  EL_TCP_HIST-1:0] hist_valid;
  reg [    EL_FLOW_W-1:0] hist_flow    [0:EL_TCP_HIST-1];
  reg [    EL_TCPV_W-1:0] hist_view    [0:EL_TCP_HIST-1];
  reg [EL_TCP_HIST_W-1:0] hist_pointer;

  // ==========================================================================
  // Lookup
  // ==========================================================================
  integer look_index;
  always @* begin
    look_hit  = 1'b0;
    look_view = {EL_TCPV_W{1'b0}};
    for (look_index = 0; look_index < EL_TCP_HIST; look_index = look_index + 1) begin
      if (hist_valid[look_index] && (hist_flow[look_index] == look_flow)) begin
        look_hit  = 1'b1;
        look_view = hist_view[look_index];
      end
    end
  end

  integer check_index;
  always @* begin
    check_hit  = 1'b0;
    check_held = 8'd0;
    check_next = 64'd0;
    for (check_index = 0; check_index < EL_TCP_HIST; check_index = check_index + 1) begin
      if (hist_valid[check_index] && (hist_flow[check_index] == check_flow)) begin
        check_hit = 1'b1;
        check_held = {
          hist_view[check_index][EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:4],
          hist_view[check_index][EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:4]
        };
        check_next = {
          hist_view[check_index][EL_TCPV_DIR_W+EL_TCPV_NEXT_LSB+:32],
          hist_view[check_index][EL_TCPV_NEXT_LSB+:32]
        };
      end
    end
  end

  // ==========================================================================
  // Victim choice
  // ==========================================================================
  reg [EL_TCP_HIST-1:0] hist_pinned;
  reg [EL_TCP_HIST-1:0] hist_same;
  integer pin_entry;
  integer pin_index;
  always @* begin
    for (pin_entry = 0; pin_entry < EL_TCP_HIST; pin_entry = pin_entry + 1) begin
      hist_pinned[pin_entry] = 1'b0;
      hist_same[pin_entry]   = hist_valid[pin_entry] && (hist_flow[pin_entry] == write_flow);
      for (pin_index = 0; pin_index < EL_TCP_PARKS; pin_index = pin_index + 1) begin
        if (pin_valid[pin_index] && hist_valid[pin_entry] &&
            (pin_flow[pin_index*EL_FLOW_W+:EL_FLOW_W] == hist_flow[pin_entry])) begin
          hist_pinned[pin_entry] = 1'b1;
        end
      end
    end
  end

  // Oldest unpinned entry from the rotating pointer
  reg     [EL_TCP_HIST_W-1:0] hist_victim;
  reg                         hist_victim_found;
  reg     [EL_TCP_HIST_W-1:0] hist_candidate;
  integer                     victim_step;
  always @* begin
    hist_victim = hist_pointer;
    hist_victim_found = 1'b0;
    hist_candidate = hist_pointer;
    for (victim_step = 0; victim_step < EL_TCP_HIST; victim_step = victim_step + 1) begin
      if (!hist_victim_found && !hist_pinned[hist_candidate]) begin
        hist_victim = hist_candidate;
        hist_victim_found = 1'b1;
      end
      hist_candidate = (hist_candidate == EL_TCP_HIST_LAST) ? {EL_TCP_HIST_W{1'b0}} :
          hist_candidate + 1'b1;
    end
  end

  reg [EL_TCP_HIST_W-1:0] hist_same_index;
  integer same_index;
  always @* begin
    hist_same_index = {EL_TCP_HIST_W{1'b0}};
    for (same_index = 0; same_index < EL_TCP_HIST; same_index = same_index + 1) begin
      if (hist_same[same_index]) begin
        hist_same_index = same_index[EL_TCP_HIST_W-1:0];
      end
    end
  end

  // Every write takes the oldest unpinned entry and retires the flow's older
  // entry, so the entries stay in write order. An update in place would keep
  // the entry's old age and let the next write evict the newest view.
  wire                     hist_retire = (|hist_same) && (hist_same_index != hist_victim);
  wire [EL_TCP_HIST_W-1:0] hist_write_index = hist_victim;

  // ==========================================================================
  // Update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid   <= {EL_TCP_HIST{1'b0}};
      hist_pointer <= {EL_TCP_HIST_W{1'b0}};
    end else if (write_valid) begin
      if (hist_retire) begin
        hist_valid[hist_same_index] <= 1'b0;
      end
      hist_valid[hist_write_index] <= 1'b1;
      hist_pointer <= (hist_victim == EL_TCP_HIST_LAST) ? {EL_TCP_HIST_W{1'b0}} : hist_victim + 1'b1;
    end
  end

  // Rule drops join the stored views, so that a record replayed from the
  // side lane sees a drop that landed while its flow waited. A view written
  // in the same cycle already carries the drop.
  genvar entry;
  generate
    for (entry = 0; entry < EL_TCP_HIST; entry = entry + 1) begin : g_entry
      wire [EL_TCPV_W-1:0] marked_view;

      el_tcp_mark u_mark (
          .enable  (drop_valid && (hist_flow[entry] == drop_flow)),
          .view    (hist_view[entry]),
          .mark    (drop_mark),
          .view_out(marked_view)
      );

      always @(posedge clk) begin
        if (write_valid && (hist_write_index == entry)) begin
          hist_flow[entry] <= write_flow;
          hist_view[entry] <= write_view;
        end else begin
          hist_view[entry] <= marked_view;
        end
      end
    end
  endgenerate

endmodule
