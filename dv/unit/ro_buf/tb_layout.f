// size of make pnr BLOCK=il_ro_buf
-GROWS=6
-GCOLS=6
-GHALO=1
-GPIPE_DEPTH=512
-GDERAND_EVENTS=16
-f dv/unit/ro_buf/tb.f
