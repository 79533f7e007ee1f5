-f rtl/xtap.f
-f rtl/xtap_sva.f
+incdir+dv/unit/xtap
dv/unit/xtap/tb_xtap.sv
