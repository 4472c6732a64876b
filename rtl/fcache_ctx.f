rtl/fcache/el_fcache_ctx.v
