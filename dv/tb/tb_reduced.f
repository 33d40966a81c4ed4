// the reduced build of rtl/build_formal.f, cases written with --geometry reduced
-GROWS=6
-GCOLS=6
-GHALO=2
-GPLANES=2
-GPIPE_DEPTH=4
-GDERAND_EVENTS=4

-f dv/tb/tb.f
