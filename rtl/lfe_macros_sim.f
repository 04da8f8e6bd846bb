sim/fakeram7_256x256.v
sim/fakeram7_256x34.v
