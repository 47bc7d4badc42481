// ============================================================================
// reset_x.f : reset check from X around a synthesized netlist
// ============================================================================
dv/common/macros/fakeram7_2048x39.sv
dv/common/macros/fakeram7_256x256.sv
dv/common/macros/fakeram7_64x256.sv
dv/common/macros/fakeregfile_64x64.sv
dv/gate/tb_cas_reset_x.sv
