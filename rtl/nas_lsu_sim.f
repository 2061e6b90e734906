-f rtl/nas_lsu.f
rtl/sim/fakeram7_2048x39.v
