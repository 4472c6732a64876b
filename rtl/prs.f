rtl/prs/el_prs_rot.v
rtl/prs/el_prs_eth.v
rtl/prs/el_prs_ip.v
rtl/prs/el_prs_ext.v
rtl/prs/el_prs_l4.v
rtl/prs/el_prs_csum.v
rtl/prs/el_prs_class.v
rtl/prs/el_prs.v
