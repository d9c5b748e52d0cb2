// top: pmd_top_hs
-f rtl/pmd_core.f
rtl/pmd_top_hs.sv
