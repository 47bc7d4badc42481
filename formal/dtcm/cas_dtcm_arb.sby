# ============================================================================
# cas_dtcm_arb.sby : wait-bound proof of the DTCM arbiter
# ============================================================================
[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 24
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL cas_pkg.sv cas_dtcm_arb.sv cas_dtcm_arb_prop.sv --top cas_dtcm_arb_prop
prep -top cas_dtcm_arb_prop

[files]
../../rtl/common/cas_pkg.sv
../../rtl/dtcm/cas_dtcm_arb.sv
cas_dtcm_arb_prop.sv
