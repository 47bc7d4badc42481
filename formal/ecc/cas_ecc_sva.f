// top: cas_ecc_sva
rtl/common/cas_pkg.sv
rtl/dtcm/cas_ecc_enc.sv
rtl/dtcm/cas_ecc_dec.sv
formal/ecc/cas_ecc_sva.sv
