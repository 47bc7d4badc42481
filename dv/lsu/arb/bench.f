// top: tb_regbus_arb
rtl/common/cas_pkg.sv
rtl/common/cas_regbus_if.sv
rtl/sys/cas_regbus_arb.sv
dv/lsu/arb/tb_regbus_arb.sv
