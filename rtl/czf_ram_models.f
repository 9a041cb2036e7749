rtl/ram/models/czf_fakeram_model.sv
rtl/ram/models/fakeram7_64x21.sv
rtl/ram/models/fakeram7_64x25.sv
rtl/ram/models/fakeram7_64x28.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_256x34.sv
rtl/ram/models/fakeram7_256x256.sv
rtl/ram/models/fakeram7_2048x39.sv
