rtl/ftbl/el_ftbl_lock.v
rtl/ftbl/el_ftbl_wdata.v
rtl/ftbl/el_ftbl_kick.v
rtl/ftbl/el_ftbl_respond.v
rtl/ftbl/el_ftbl.v
