[tasks]
entries2_mb2 mb2 rules
entries2_mb2_bound mb2 bound
entries2_mb2_wait mb2 wait
entries4_mb4 mb4 rules
entries4_mb4_bound mb4 bound
entries4_mb4_wait mb4 wait

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
mb2: read_slang --top lgn_ctx_cache_formal -G ENTRIES=2 -G MB_DEPTH=2 lgn_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_cfg_if.sv lgn_mem_rd_if.sv lgn_sync_status_if.sv lgn_rr_arb.sv lgn_ctx_dir_walker.sv lgn_ctx_cache.sv lgn_ctx_cache_formal.sv
mb4: read_slang --top lgn_ctx_cache_formal -G ENTRIES=4 -G MB_DEPTH=4 lgn_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_cfg_if.sv lgn_mem_rd_if.sv lgn_sync_status_if.sv lgn_rr_arb.sv lgn_ctx_dir_walker.sv lgn_ctx_cache.sv lgn_ctx_cache_formal.sv
prep -top lgn_ctx_cache_formal
rules: delete c:*a_miss_walks* c:*a_req_wait* c:*a_cmd_wait*
bound: delete t:$check r:FLAVOR=assert %i c:*a_miss_walks* %d
wait: delete t:$check r:FLAVOR=assert %i c:*a_req_wait* c:*a_cmd_wait* %u %d

[files]
../../rtl/lgn_pkg.sv
../../rtl/if/lgn_stream_if.sv
../../rtl/if/lgn_flow_if.sv
../../rtl/if/lgn_cfg_if.sv
../../rtl/if/lgn_mem_rd_if.sv
../../rtl/if/lgn_sync_status_if.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/ctx_cache/lgn_ctx_dir_walker.sv
../../rtl/ctx_cache/lgn_ctx_cache.sv
lgn_ctx_cache_formal.sv
