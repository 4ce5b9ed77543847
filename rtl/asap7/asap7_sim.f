rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeregfile_128x64.sv
-f rtl/asap7/asap7.f
