// top: tb_decode
-GBUILD_M=0
rtl/common/cas_pkg.sv
rtl/lsu/cas_lsu_pkg.sv
rtl/decode/cas_decode_pkg.sv
rtl/vector/cas_vector_pkg.sv
rtl/decode/cas_dec_s.sv
rtl/decode/cas_dec_ls.sv
rtl/decode/cas_dec_v.sv
rtl/decode/cas_steer.sv
rtl/decode/cas_regfile.sv
rtl/decode/cas_scoreboard.sv
rtl/decode/cas_bypass.sv
rtl/decode/cas_commit.sv
rtl/decode/cas_operands.sv
rtl/decode/cas_pipe.sv
rtl/decode/cas_decode.sv
rtl/scalar/cas_scalar.sv
rtl/chk/cas_chk_reset_gate.sv
rtl/chk/cas_decode_chk.sv
rtl/chk/cas_decode_bind.sv
dv/decode/cas_decode_tb_pkg.sv
dv/decode/cas_decode_tb_gen_pkg.sv
dv/decode/tb_decode_vslot.sv
dv/decode/tb_decode.sv
