[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top nas_lsm_formal -I include -I rtl_include nas_lsm.v nas_lsm_formal.sv
prep -top nas_lsm_formal
chformal -assert -remove t:$check c:*a_age* c:*a_older* %u %d

[files]
include/nas_params.vh     dv/formal/include/nas_params.vh
rtl_include/nas_defs.vh   rtl/include/nas_defs.vh
nas_lsm.v                 rtl/nas_lsm.v
nas_lsm_formal.sv         dv/formal/nas_lsm_formal.sv
