-f rtl/gw46.f
-f dv/tb/tb.f
