[options]
mode prove
timeout 600
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top nas_alloc_lists_formal -I rtl_include nas_alloc_pick.v nas_alloc_count.v nas_alloc_room.v nas_alloc_free.v nas_alloc_tags.v nas_alloc_commit.v nas_alloc.v nas_alloc_lists_formal.sv
prep -top nas_alloc_lists_formal

[files]
rtl_include/nas_params.vh       rtl/include/nas_params.vh
rtl_include/nas_defs.vh         rtl/include/nas_defs.vh
nas_alloc_pick.v                rtl/nas_alloc_pick.v
nas_alloc_count.v               rtl/nas_alloc_count.v
nas_alloc_room.v                rtl/nas_alloc_room.v
nas_alloc_free.v                rtl/nas_alloc_free.v
nas_alloc_tags.v                rtl/nas_alloc_tags.v
nas_alloc_commit.v              rtl/nas_alloc_commit.v
nas_alloc.v                     rtl/nas_alloc.v
nas_alloc_lists_formal.sv       dv/formal/nas_alloc_lists_formal.sv
