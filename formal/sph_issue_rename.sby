[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SPH_BUILD_SMALL sph_pkg.sv sph_issue_pkg.sv sph_wdrr_arb.sv sph_issue_rename.sv sph_issue_rename_formal.sv --top sph_issue_rename_formal
prep -top sph_issue_rename_formal

[files]
sph_pkg.sv ../build/formal/sizes/rename/sph_pkg.sv
../rtl/sph_issue_pkg.sv
../rtl/sph_wdrr_arb.sv
../rtl/sph_issue_rename.sv
sph_issue_rename_formal.sv
