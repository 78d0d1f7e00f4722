rtl/sph_pkg.sv
rtl/sph_lg_pkg.sv
rtl/sph_ram_1r1w.sv
rtl/models/fakeregfile_128x64.sv
rtl/sph_lzc.sv
rtl/sph_incr.sv
rtl/sph_lg_fma.sv
rtl/sph_lg_fpu.sv
rtl/sph_lg_fmisc_to_int.sv
rtl/sph_lg_fmisc_to_fp.sv
rtl/sph_lg_fmisc_elem.sv
rtl/sph_lg_fmisc.sv
rtl/sph_lg_mul.sv
rtl/sph_lg_alu_body.sv
rtl/sph_lg_alu.sv
rtl/sph_lg_vrf.sv
rtl/sph_lg_collector.sv
rtl/sph_lg_load_row.sv
rtl/sph_lg_xfer.sv
rtl/sph_lg_scoreboard.sv
rtl/sph_lane_group.sv
rtl/check/sph_lane_group_check.sv
rtl/check/sph_lg_collector_check.sv
rtl/check/sph_lg_fpu_cover.sv
dv/unit/lane_group/sph_lane_group_tb.sv
