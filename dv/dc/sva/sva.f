dv/dc/sva/nas_dc_tag_sva.sv
dv/dc/sva/nas_dc_data_sva.sv
dv/dc/sva/nas_dc_ldpipe_sva.sv
dv/dc/sva/nas_dc_stpipe_sva.sv
dv/dc/sva/nas_dc_mshr_sva.sv
dv/dc/sva/nas_dc_probe_sva.sv
dv/dc/sva/nas_dc_wb_sva.sv
dv/dc/sva/nas_dc_cov.sv
