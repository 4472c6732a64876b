rtl/disp/el_disp_free.v
rtl/disp/el_disp_track.v
rtl/disp/el_disp_stage.v
rtl/disp/el_disp.v
