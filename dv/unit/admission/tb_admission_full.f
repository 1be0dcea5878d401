+define+GTM_MACROS
-GNUM_QUEUES=4096
-GNUM_CELLS=16384
dv/macros/gtm_macro_1r1w_model.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
-f dv/unit/admission/tb_admission.f
