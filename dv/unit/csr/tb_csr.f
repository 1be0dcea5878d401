rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_sp.sv
rtl/gtm_cmd.sv
rtl/gtm_csr_regs.sv
rtl/gtm_csr.sv
dv/unit/csr/tb_csr.sv
