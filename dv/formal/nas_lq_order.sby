[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top nas_lq_order_formal -I include -I rtl_include nas_lq_search.v nas_lq_ordf.v nas_lq_order_formal.sv
prep -top nas_lq_order_formal

[files]
include/nas_params.vh       dv/formal/include/nas_params.vh
rtl_include/nas_defs.vh     rtl/include/nas_defs.vh
rtl_include/nas_age_fn.vh   rtl/include/nas_age_fn.vh
nas_lq_search.v             rtl/nas_lq_search.v
nas_lq_ordf.v               rtl/nas_lq_ordf.v
nas_lq_order_formal.sv      dv/formal/nas_lq_order_formal.sv
