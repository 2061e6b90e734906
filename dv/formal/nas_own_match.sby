[options]
mode prove
timeout 240
depth 1

[engines]
smtbmc yices

[script]
read_slang --top nas_own_match_formal -I rtl_include nas_own_match.v nas_own_match_formal.sv
prep -top nas_own_match_formal

[files]
rtl_include/nas_params.vh       rtl/include/nas_params.vh
rtl_include/nas_defs.vh         rtl/include/nas_defs.vh
nas_own_match.v                 rtl/nas_own_match.v
nas_own_match_formal.sv        dv/formal/nas_own_match_formal.sv
