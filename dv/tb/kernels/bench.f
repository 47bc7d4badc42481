// top: tb_kernels
-f rtl/cas_m.f
-f rtl/chk/cas_chk_m.f
-f dv/tb/kernels/kernels.f
