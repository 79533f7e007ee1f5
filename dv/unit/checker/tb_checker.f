-f rtl/checker.f
-f rtl/checker_sva.f
+incdir+dv/unit/checker
dv/unit/checker/tb_checker.sv
