rtl/fcache/el_fcache_issue.v
rtl/fcache/el_fcache_own.v
rtl/fcache/el_fcache_tags.v
rtl/fcache/el_fcache_search.v
rtl/fcache/el_fcache_keys.v
rtl/fcache/el_fcache_records.v
rtl/fcache/el_fcache_decide.v
rtl/fcache/el_fcache_l2.v
rtl/fcache/el_fcache_credit.v
rtl/fcache/el_fcache_pipe.v
rtl/fcache/el_fcache_ctx.v
rtl/fcache/el_fcache_sweep.v
rtl/fcache/el_fcache_hold.v
rtl/fcache/el_fcache.v
