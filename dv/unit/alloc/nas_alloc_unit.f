+incdir+rtl/include
rtl/nas_alloc_pick.v
rtl/nas_alloc_room.v
rtl/nas_alloc_count.v
rtl/nas_alloc_free.v
rtl/nas_alloc_tags.v
rtl/nas_alloc_commit.v
rtl/nas_alloc.v
dv/sva/nas_alloc_sva.sv
dv/unit/alloc/tb_nas_alloc.sv
