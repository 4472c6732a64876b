// ============================================================================
// el_disp_chk.sv : dispatcher open-packet table checker
// ============================================================================

module el_disp_chk #(
    parameter integer OPEN  = 2,
    parameter integer PKT_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               range_valid,
    input logic               range_first,
    input logic               range_need_open,
    input logic               open_free,
    input logic [   OPEN-1:0] open_valid,
    input logic [OPEN*PKT_W-1:0] open_pkt
);

  // Open entries
  // el_tcp leaves at most one frame open per park entry, so a range that
  // opens a packet always finds a free entry and never waits for one.
  assert property (@(posedge clk) disable iff (!rst_n)
                   range_valid && range_first && range_need_open |-> open_free)
  else $error("el_disp_chk: open-packet table full for a range without last");

  // One entry per packet
  always @(posedge clk) begin
    if (rst_n) begin
      for (int first = 0; first < OPEN; first++) begin
        for (int second = first + 1; second < OPEN; second++) begin
          assert (!(open_valid[first] && open_valid[second] &&
                    open_pkt[first*PKT_W+:PKT_W] == open_pkt[second*PKT_W+:PKT_W]))
          else $error("el_disp_chk: packet %0d open twice", open_pkt[first*PKT_W+:PKT_W]);
        end
      end
    end
  end

endmodule

bind el_disp el_disp_chk #(
    .OPEN (DISP_OPEN),
    .PKT_W(EL_PKT_ID_W)
) u_el_disp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .range_valid    (dsp_pend_valid),
    .range_first    (bld_first),
    .range_need_open(bld_need_open),
    .open_free      (opn_free),
    .open_valid     (opn_valid),
    .open_pkt       ({opn_pkt[1], opn_pkt[0]})
);
