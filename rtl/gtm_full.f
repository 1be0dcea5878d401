-f rtl/gtm.f
