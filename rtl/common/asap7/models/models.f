rtl/common/asap7/models/wh_asap7_macro_model_1p.sv
rtl/common/asap7/models/wh_asap7_macro_model_2p.sv
rtl/common/asap7/models/fakeram7_128x64.sv
rtl/common/asap7/models/fakeram7_2048x39.sv
rtl/common/asap7/models/fakeram7_256x256.sv
rtl/common/asap7/models/fakeram7_256x32.sv
rtl/common/asap7/models/fakeram7_256x34.sv
rtl/common/asap7/models/fakeram7_64x21.sv
rtl/common/asap7/models/fakeram7_64x25.sv
rtl/common/asap7/models/fakeram7_64x256.sv
rtl/common/asap7/models/fakeram7_64x28.sv
rtl/common/asap7/models/fakeram_256x128.sv
rtl/common/asap7/models/fakeram_256x64.sv
rtl/common/asap7/models/fakeram_32x46.sv
rtl/common/asap7/models/fakeram_512x8.sv
rtl/common/asap7/models/fakeram_64x20.sv
rtl/common/asap7/models/fakeram_64x22.sv
rtl/common/asap7/models/fakeregfile_128x64.sv
rtl/common/asap7/models/fakeregfile_32x46.sv
rtl/common/asap7/models/fakeregfile_64x64.sv
