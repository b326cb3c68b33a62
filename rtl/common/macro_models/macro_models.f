rtl/common/macro_models/fakeram7_256x256.v
rtl/common/macro_models/fakeram7_64x256.v
rtl/common/macro_models/fakeram7_2048x39.v
rtl/common/macro_models/fakeram7_256x32.v
rtl/common/macro_models/fakeram7_128x64.v
rtl/common/macro_models/fakeregfile_128x64.v
rtl/common/macro_models/fakeregfile_64x64.v
rtl/common/macro_models/fakeregfile_32x46.v
