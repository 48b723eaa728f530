rtl/lib/sim/gd_sim_fakeram.sv
rtl/lib/sim/gd_sim_fakeregfile.sv
rtl/lib/sim/fakeram7_64x21.sv
rtl/lib/sim/fakeram7_64x25.sv
rtl/lib/sim/fakeram7_64x28.sv
rtl/lib/sim/fakeram7_64x256.sv
rtl/lib/sim/fakeram7_128x64.sv
rtl/lib/sim/fakeram7_256x32.sv
rtl/lib/sim/fakeram7_256x34.sv
rtl/lib/sim/fakeram7_256x256.sv
rtl/lib/sim/fakeram7_2048x39.sv
rtl/lib/sim/fakeram_256x64.sv
rtl/lib/sim/fakeram_256x128.sv
rtl/lib/sim/fakeram_512x8.sv
rtl/lib/sim/fakeram_32x46.sv
rtl/lib/sim/fakeram_64x20.sv
rtl/lib/sim/fakeram_64x22.sv
rtl/lib/sim/fakeregfile_32x46.sv
rtl/lib/sim/fakeregfile_64x64.sv
rtl/lib/sim/fakeregfile_128x64.sv
