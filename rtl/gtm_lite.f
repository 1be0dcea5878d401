-GPFC_EN=0
-GWRED_EN=0
-GMCAST_EN=0
-f rtl/gtm.f
