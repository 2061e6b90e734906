[options]
mode prove
timeout 240
depth 1

[engines]
smtbmc yices

[script]
read_slang --top nas_alloc_tree_formal -I rtl_include nas_alloc_pick.v nas_alloc_count.v nas_alloc_tree_formal.sv
prep -top nas_alloc_tree_formal

[files]
rtl_include/nas_params.vh       rtl/include/nas_params.vh
rtl_include/nas_defs.vh         rtl/include/nas_defs.vh
nas_alloc_pick.v                rtl/nas_alloc_pick.v
nas_alloc_count.v               rtl/nas_alloc_count.v
nas_alloc_tree_formal.sv        dv/formal/nas_alloc_tree_formal.sv
