-GTAPS=3
-f dv/unit/xtc/tb.f
