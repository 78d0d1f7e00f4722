rtl/sph_pkg.sv
rtl/sph_lg_pkg.sv
rtl/sph_lzc.sv
rtl/sph_incr.sv
rtl/sph_lg_fma.sv
rtl/sph_lg_fpu.sv
rtl/sph_lg_fmisc_elem.sv
rtl/sph_lg_fmisc_to_fp.sv
rtl/sph_lg_fmisc_to_int.sv
rtl/sph_lg_fmisc.sv
dv/unit/fpu/sph_fpu_tb.sv
