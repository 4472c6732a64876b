rtl/ftbl/el_ftbl_pick.v
rtl/ftbl/el_ftbl_lock.v
rtl/ftbl/el_ftbl_wdata.v
rtl/ftbl/el_ftbl_kick.v
rtl/ftbl/el_ftbl_refuse.v
rtl/ftbl/el_ftbl_lost.v
rtl/ftbl/el_ftbl_respond.v
rtl/ftbl/el_ftbl_match.v
rtl/ftbl/el_ftbl_sweep.v
rtl/ftbl/el_ftbl_issue.v
rtl/ftbl/el_ftbl_ops.v
rtl/ftbl/el_ftbl.v
