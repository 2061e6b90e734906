[options]
mode prove
timeout 240
depth 8

[engines]
smtbmc yices

[script]
read_slang --top nas_alloc_room_formal -I rtl_include -I . nas_alloc_room.v nas_alloc_room_formal.sv
prep -top nas_alloc_room_formal

[files]
rtl_include/nas_params.vh       rtl/include/nas_params.vh
rtl_include/nas_defs.vh         rtl/include/nas_defs.vh
nas_alloc_room.v                rtl/nas_alloc_room.v
nas_alloc_room_formal.sv        dv/formal/nas_alloc_room_formal.sv
sva/nas_alloc_room_rule.svh     dv/sva/nas_alloc_room_rule.svh
