+incdir+rtl/include
rtl/nas_rst_sync.v
rtl/nas_dc_tag_ram.v
rtl/nas_dc_data_ram.v
rtl/nas_dc_tag.v
rtl/nas_dc_data.v
rtl/nas_dc_ldpipe.v
rtl/nas_dc_stpipe_slot.v
rtl/nas_dc_stpipe_wq.v
rtl/nas_dc_stpipe.v
rtl/nas_dc_mshr_entry.v
rtl/nas_dc_mshr_pick.v
rtl/nas_dc_mshr_victim.v
rtl/nas_dc_mshr.v
rtl/nas_dc_probe.v
rtl/nas_dc_wb.v
rtl/nas_dc.v
