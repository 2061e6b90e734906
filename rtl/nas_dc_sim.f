-f rtl/nas_dc.f
rtl/sim/fakeram7_64x256.v
rtl/sim/fakeram7_256x256.v
