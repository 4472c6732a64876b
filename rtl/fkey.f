rtl/fkey/el_fkey_lane.v
rtl/fkey/el_fkey.v
