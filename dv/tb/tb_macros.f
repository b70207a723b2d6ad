+define+RGL_USE_MACROS
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
-f dv/tb/tb.f
