sim/fakeram_32x46.v
sim/fakeram7_64x28.v
sim/fakeram7_128x64.v
sim/fakeram7_256x32.v
sim/fakeram7_256x34.v
