# ============================================================================
# cas_loop.sby : loop-counter sequencing proof
# ============================================================================
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cas_pkg.sv cas_regbus_if.sv cas_fetch_pkg.sv cas_loop.sv cas_loop_prop.sv --top cas_loop_prop
prep -top cas_loop_prop

[files]
../../rtl/common/cas_pkg.sv
../../rtl/common/cas_regbus_if.sv
../../rtl/fetch/cas_fetch_pkg.sv
../../rtl/fetch/cas_loop.sv
cas_loop_prop.sv
