# ============================================================================
# cas_mpu_lookup.sby : MPU lookup containment proof
# ============================================================================
[tasks]
granule
lookup

[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
granule: read_slang -D FORMAL -D GRANULE_LEMMA cas_pkg.sv cas_mpu_if.sv cas_mpu_lookup.sv cas_mpu_lookup_prop.sv --top cas_mpu_lookup_prop
lookup: read_slang -D FORMAL cas_pkg.sv cas_mpu_if.sv cas_mpu_lookup.sv cas_mpu_lookup_prop.sv --top cas_mpu_lookup_prop
prep -top cas_mpu_lookup_prop

[files]
../../rtl/common/cas_pkg.sv
../../rtl/common/cas_mpu_if.sv
../../rtl/mpu/cas_mpu_lookup.sv
cas_mpu_lookup_prop.sv
