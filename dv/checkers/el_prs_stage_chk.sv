// ============================================================================
// el_prs_stage_chk.sv : parser stage valids clear in reset
// ============================================================================
module el_prs_stage_chk #(
    parameter integer W = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [W-1:0] stage_valid
);

  stage_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> stage_valid == '0)
  else $error("parser stage valid set during reset");

endmodule

bind el_prs_eth el_prs_stage_chk #(.W(1)) u_stage_chk (.clk(clk), .rst_n(rst_n), .stage_valid(eth_valid_s1));
bind el_prs_ip el_prs_stage_chk #(.W(1)) u_stage_chk (.clk(clk), .rst_n(rst_n), .stage_valid(ip_valid_s1));
bind el_prs_ext el_prs_stage_chk #(.W(1)) u_stage_chk (.clk(clk), .rst_n(rst_n), .stage_valid(ext_valid_s1));
bind el_prs_l4 el_prs_stage_chk #(.W(1)) u_stage_chk (.clk(clk), .rst_n(rst_n), .stage_valid(l4_valid_s1));
bind el_prs_class el_prs_stage_chk #(.W(2)) u_stage_chk (.clk(clk), .rst_n(rst_n), .stage_valid({cl_valid_s2, cl_valid_s1}));
bind el_prs_csum el_prs_stage_chk #(.W(4)) u_stage_chk (
    .clk(clk), .rst_n(rst_n), .stage_valid({cs_valid_s3, cs_valid_s2, cs_valid_s1, cs_valid_s0}));
