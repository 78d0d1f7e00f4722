rtl/check/sph_isc_check.sv
rtl/check/sph_xlu_check.sv
