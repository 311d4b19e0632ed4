rtl/common/asap7/fakeram7_128x64.v
rtl/common/asap7/fakeram7_256x256.v
rtl/common/asap7/fakeram7_64x256.v
rtl/common/asap7/fakeregfile_128x64.v
rtl/common/asap7/fakeregfile_32x46.v
rtl/common/asap7/fakeregfile_64x64.v
