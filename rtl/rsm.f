rtl/rsm/el_rsm_axi.v
rtl/rsm/el_rsm_free.v
rtl/rsm/el_rsm_list.v
rtl/rsm/el_rsm_cmp.v
rtl/rsm/el_rsm_hold.v
rtl/rsm/el_rsm_rel.v
rtl/rsm/el_rsm_seq.v
rtl/rsm/el_rsm_ctl.v
rtl/rsm/el_rsm_disp.v
rtl/rsm/el_rsm_turn.v
rtl/rsm/el_rsm_port.v
rtl/rsm/el_rsm.v
