rtl/gtm_pkg.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_wred.sv
rtl/gtm_admission_queues.sv
rtl/gtm_admission_counts.sv
rtl/gtm_admission_margins.sv
rtl/gtm_admission.sv
dv/unit/admission/tb_admission.sv
dv/bind/gtm_admission_releases.sv
