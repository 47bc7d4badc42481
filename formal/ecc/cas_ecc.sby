# ============================================================================
# cas_ecc.sby : single correction and double detection of the DTCM code
# ============================================================================
[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cas_pkg.sv cas_ecc_enc.sv cas_ecc_dec.sv cas_ecc_prop.sv --top cas_ecc_prop
prep -top cas_ecc_prop

[files]
../../rtl/common/cas_pkg.sv
../../rtl/dtcm/cas_ecc_enc.sv
../../rtl/dtcm/cas_ecc_dec.sv
cas_ecc_prop.sv
