[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SPH_BUILD_SMALL sph_pkg.sv sph_ctu_rob.sv sph_ctu_rob_formal.sv --top sph_ctu_rob_formal
prep -top sph_ctu_rob_formal

[files]
../rtl/sph_pkg.sv
../rtl/sph_ctu_rob.sv
sph_ctu_rob_formal.sv
