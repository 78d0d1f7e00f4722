dv/model/sph_ref_pkg.sv
dv/tb/sph_tb_if.sv
dv/tb/sph_tb_pkg.sv
dv/tests/sph_perf_pkg.sv
dv/tests/sph_tests_pkg.sv
dv/tests/sph_tests_mem_pkg.sv
dv/tests/sph_tests_fault_pkg.sv
dv/tests/sph_tests_xlu_pkg.sv
dv/tests/sph_tests_iso_pkg.sv
dv/tests/sph_tests_gather_pkg.sv
dv/tests/sph_tests_scatter_pkg.sv
dv/tests/sph_tests_lanes_pkg.sv
dv/tests/sph_lane_rate_probe.sv
dv/tests/sph_drain_rate_probe.sv
dv/tests/sph_perf_probe.sv
dv/tests/sph_tests_dispatch_pkg.sv
dv/tests/sph_tests_prog_pkg.sv
dv/tests/sph_tests_xlu_directed_pkg.sv
dv/tests/sph_tests_review_pkg.sv
dv/tests/sph_tests_fred_pkg.sv
dv/tests/sph_tests_corner_pkg.sv
dv/tests/sph_tests_fsum_pkg.sv
dv/tests/sph_tests_drain_copy_pkg.sv
dv/tb/sph_tb.sv
dv/tests/sph_iso_probe.sv
dv/tests/sph_chain_probe.sv
dv/tests/sph_fsum_probe.sv
dv/tests/sph_elemops_probe.sv
