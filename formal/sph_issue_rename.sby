[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -D SPH_BUILD_SMALL sph_pkg.sv sph_issue_pkg.sv sph_wdrr_arb.sv sph_issue_rename.sv sph_issue_rename_formal.sv --top sph_issue_rename_formal -G Depth=9 -G ArchUsed=4 -G Active=1
prep -top sph_issue_rename_formal

[files]
../rtl/sph_pkg.sv
../rtl/sph_issue_pkg.sv
../rtl/sph_wdrr_arb.sv
../rtl/sph_issue_rename.sv
sph_issue_rename_formal.sv
