-f rtl/imd.f
