sim/fakeram7_256x256.v
sim/fakeram7_256x34.v
sim/fakeram7_64x256.v
sim/fakeram_512x8.v
