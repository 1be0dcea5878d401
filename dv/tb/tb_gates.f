-GNUM_QUEUES=512
-GNUM_CELLS=2048
rtl/gtm_pkg.sv
dv/macros/gtm_macro_sp_model.sv
dv/macros/gtm_macro_1r1w_model.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
+incdir+dv/tb
dv/tb/tb.sv
