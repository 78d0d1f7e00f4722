[tasks]
prove
order

[options]
prove: mode prove
prove: depth 1
order: mode bmc
order: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SPH_BUILD_SMALL sph_pkg.sv sph_isc_layer.sv sph_isc.sv sph_isc_formal.sv --top sph_isc_formal
order: read_slang -D SPH_BUILD_SMALL sph_pkg.sv sph_isc_layer.sv sph_isc.sv sph_isc_formal.sv --top sph_isc_formal -G ZeroOne=1
prep -top sph_isc_formal

[files]
../rtl/sph_pkg.sv
../rtl/sph_isc_layer.sv
../rtl/sph_isc.sv
sph_isc_formal.sv
