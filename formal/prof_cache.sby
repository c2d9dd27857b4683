[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I rtl rtl/pcp_pkg.sv rtl/prof/pcp_prof_cache.sv pcp_prof_cache_props.sv --top pcp_prof_cache_props
prep -top pcp_prof_cache_props

[files]
rtl
formal/pcp_prof_cache_props.sv
