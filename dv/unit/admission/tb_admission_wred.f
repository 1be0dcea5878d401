-GWRED_EN=1
-f dv/unit/admission/tb_admission.f
