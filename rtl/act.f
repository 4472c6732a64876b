rtl/act/el_act.v
