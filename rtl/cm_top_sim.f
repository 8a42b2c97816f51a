-F cm_top.f
sim/fakeram7_2048x39.v
