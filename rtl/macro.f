rtl/macro/fakeram7_2048x39.v
rtl/macro/fakeregfile_128x64.v
