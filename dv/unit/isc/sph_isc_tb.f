rtl/sph_pkg.sv
rtl/sph_isc_layer.sv
rtl/sph_isc.sv
rtl/check/sph_isc_check.sv
dv/unit/isc/sph_isc_tb.sv
