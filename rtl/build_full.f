-f rtl/il_l1calo.f
--top il_l1calo
