-f rtl/il_l1calo.f
--top il_l1calo

// reduced geometry for proofs
-GROWS=6
-GCOLS=6
-GHALO=2
-GPLANES=2
-GPIPE_DEPTH=4
-GDERAND_EVENTS=4
