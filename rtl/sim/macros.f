rtl/sim/fakeregfile_128x64.v
rtl/sim/fakeregfile_64x64.v
