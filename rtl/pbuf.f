rtl/pbuf/el_pbuf_banks.v
rtl/pbuf/el_pbuf_free.v
rtl/pbuf/el_pbuf_pack.v
rtl/pbuf/el_pbuf_wr.v
rtl/pbuf/el_pbuf_rdport.v
rtl/pbuf/el_pbuf_rel.v
rtl/pbuf/el_pbuf_dispatch.v
rtl/pbuf/el_pbuf_egress.v
rtl/pbuf/el_pbuf_walk.v
rtl/pbuf/el_pbuf.v
