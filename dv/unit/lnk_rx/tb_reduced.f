// reduced geometry of the formal build
-GROWS=6
-GCOLS=6
-f dv/unit/lnk_rx/tb.f
