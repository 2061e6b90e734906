+incdir+rtl/include
rtl/nas_csr.v
dv/sva/nas_csr_sva.sv
dv/unit/pred/tb_nas_csr.sv
