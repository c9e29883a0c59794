-GTAPS=7
-f dv/unit/xtc/tb.f
