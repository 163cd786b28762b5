rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_64x256.sv
