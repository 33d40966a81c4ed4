// reduced geometry of the formal build
-GROWS=6
-GCOLS=6
-GHALO=2
-GPIPE_DEPTH=4
-GDERAND_EVENTS=4
-f dv/unit/ro_buf/tb.f
