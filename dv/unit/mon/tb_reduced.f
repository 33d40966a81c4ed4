// reduced geometry of the formal build
-GROWS=6
-GCOLS=6
-GHALO=2
-GPLANES=2
-f dv/unit/mon/tb.f
