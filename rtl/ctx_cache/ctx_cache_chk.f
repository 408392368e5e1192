rtl/ctx_cache/lgn_ctx_cache_chk.sv
rtl/ctx_cache/lgn_ctx_cache_bind.sv
rtl/ctx_cache/lgn_ctx_cache_formal_chk.sv
rtl/ctx_cache/lgn_ctx_cache_formal_bind.sv
