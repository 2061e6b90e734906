[options]
mode prove
timeout 240
depth 2

[engines]
smtbmc yices

[script]
read_slang --top nas_sq_filter_formal -I include -I rtl_include nas_sq_hash.v nas_sq_filter.v nas_sq_filter_formal.sv
prep -top nas_sq_filter_formal

[files]
include/nas_params.vh       dv/formal/include/nas_params.vh
rtl_include/nas_defs.vh     rtl/include/nas_defs.vh
nas_sq_hash.v               rtl/nas_sq_hash.v
nas_sq_filter.v             rtl/nas_sq_filter.v
nas_sq_filter_formal.sv     dv/formal/nas_sq_filter_formal.sv
