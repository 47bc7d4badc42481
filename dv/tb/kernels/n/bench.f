// top: tb_kernels
+define+CAS_TB_BUILD_N
-f rtl/cas_n.f
-f rtl/chk/cas_chk_n.f
-f dv/tb/kernels/kernels.f
