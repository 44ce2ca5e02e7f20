-D IT_RAM_FAKERAM7
-f rtl/imp_trace.f
