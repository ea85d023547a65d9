-f rtl/gw4.f
-f dv/tb/tb.f
