[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SPH_BUILD_SMALL sph_pkg.sv sph_lsq_pkg.sv sph_lsq_st_pkg.sv sph_lsq_moq_walk.sv sph_lsq_moq.sv sph_lsq_moq_formal.sv --top sph_lsq_moq_formal
prep -top sph_lsq_moq_formal

[files]
sph_pkg.sv ../build/formal/sizes/moq/sph_pkg.sv
../rtl/sph_lsq_pkg.sv
../rtl/sph_lsq_st_pkg.sv
../rtl/sph_lsq_moq_walk.sv
../rtl/sph_lsq_moq.sv
sph_lsq_moq_formal.sv
