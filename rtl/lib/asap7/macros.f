rtl/lib/asap7/el_ram_sp_macro.v
rtl/lib/asap7/el_ram_1r1w_macro.v
