rtl/common/asap7/fakeregfile_32x46.v
rtl/common/asap7/fakeregfile_64x64.v
rtl/common/asap7/fakeregfile_128x64.v
