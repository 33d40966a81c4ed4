// reduced geometry of the formal build
-GROWS=6
-GCOLS=6
-GHALO=2
-f dv/unit/esum/tb.f
