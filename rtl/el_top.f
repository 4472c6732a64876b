+incdir+rtl/include
-f rtl/lib.f
-f rtl/prs.f
-f rtl/fkey.f
-f rtl/fcache.f
-f rtl/ftbl.f
-f rtl/tcp.f
-f rtl/rsm.f
-f rtl/pbuf.f
-f rtl/disp.f
-f rtl/dfa.f
-f rtl/act.f
-f rtl/evq.f
-f rtl/csr.f
rtl/top/el_top.v
