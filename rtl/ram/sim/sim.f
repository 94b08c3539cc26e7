fakeram7_128x64.v
fakeram7_256x32.v
fakeregfile_128x64.v
fakeregfile_64x64.v
fakeregfile_32x46.v
