+define+SPH_BUILD_SMALL
rtl/sph_pkg.sv
dv/model/sph_ref_pkg.sv
dv/tb/sph_tb_if.sv
dv/tb/sph_tb_pkg.sv
dv/tests/sph_tests_pkg.sv
dv/gate/sph_gate_tb.sv
dv/gate/sph_gate_reset_tb.sv
