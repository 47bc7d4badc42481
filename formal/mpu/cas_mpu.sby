# ============================================================================
# cas_mpu.sby : MPU register, lock and fault-state proof
# ============================================================================
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cas_pkg.sv cas_regbus_if.sv cas_mpu_if.sv cas_mpu_lookup.sv cas_irq.sv cas_mpu.sv cas_mpu_prop.sv --top cas_mpu_prop
prep -top cas_mpu_prop

[files]
../../rtl/common/cas_pkg.sv
../../rtl/common/cas_regbus_if.sv
../../rtl/common/cas_mpu_if.sv
../../rtl/mpu/cas_mpu_lookup.sv
../../rtl/mpu/cas_irq.sv
../../rtl/mpu/cas_mpu.sv
cas_mpu_prop.sv
