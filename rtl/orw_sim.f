-f rtl/orw.f
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram_256x128.sv
