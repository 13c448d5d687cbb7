dv/macro_models/fakeram7_128x64.v
dv/macro_models/fakeram7_2048x39.v
dv/macro_models/fakeram7_256x256.v
dv/macro_models/fakeram7_256x32.v
dv/macro_models/fakeram7_256x34.v
dv/macro_models/fakeram7_64x256.v
dv/macro_models/fakeram_256x128.v
dv/macro_models/fakeram_256x64.v
dv/macro_models/fakeregfile_32x46.v
dv/macro_models/fakeregfile_64x64.v
