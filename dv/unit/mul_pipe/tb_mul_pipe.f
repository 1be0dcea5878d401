rtl/gtm_pkg.sv
rtl/lib/gtm_mul_pipe.sv
dv/unit/mul_pipe/tb_mul_pipe.sv
