-F cm_drbg.f
sim/fakeram7_64x256.v
sim/fakeram_256x128.v
