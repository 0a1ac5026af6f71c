rtl/common/fakeram/ldw_fakeram_model.sv
rtl/common/fakeram/fakeram7_128x64.sv
rtl/common/fakeram/fakeram7_2048x39.sv
rtl/common/fakeram/fakeram7_256x256.sv
rtl/common/fakeram/fakeram7_256x32.sv
rtl/common/fakeram/fakeram7_256x34.sv
rtl/common/fakeram/fakeram7_64x21.sv
rtl/common/fakeram/fakeram7_64x25.sv
rtl/common/fakeram/fakeram7_64x256.sv
rtl/common/fakeram/fakeram7_64x28.sv
rtl/common/fakeram/fakeram_256x128.sv
rtl/common/fakeram/fakeram_256x64.sv
rtl/common/fakeram/fakeram_32x46.sv
rtl/common/fakeram/fakeram_512x8.sv
rtl/common/fakeram/fakeram_64x20.sv
rtl/common/fakeram/fakeram_64x22.sv
