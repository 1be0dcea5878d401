-GNUM_QUEUES=512
-GNUM_CELLS=2048
-f rtl/gtm.f
