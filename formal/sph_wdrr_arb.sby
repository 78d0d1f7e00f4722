[tasks]
n2_prove n2 prove
n4_prove n4 prove
n4_wide_prove n4_wide prove
n2_cover n2 cover
n2_grants n2_unit unit prove
n4_grants n4_unit unit prove

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
unit: smtbmc bitwuzla
~unit: smtbmc yices

[script]
n2: read_slang sph_wdrr_arb.sv sph_wdrr_arb_formal.sv --top sph_wdrr_arb_formal -G N=2
n4: read_slang sph_wdrr_arb.sv sph_wdrr_arb_formal.sv --top sph_wdrr_arb_formal -G N=4
n4_wide: read_slang sph_wdrr_arb.sv sph_wdrr_arb_formal.sv --top sph_wdrr_arb_formal -G N=4 -G WeightW=4 -G CostW=3 -G CreditW=8
n2_unit: read_slang sph_wdrr_arb.sv sph_wdrr_arb_formal.sv --top sph_wdrr_arb_formal -G N=2 -G UnitCost=1
n4_unit: read_slang sph_wdrr_arb.sv sph_wdrr_arb_formal.sv --top sph_wdrr_arb_formal -G N=4 -G UnitCost=1
prep -top sph_wdrr_arb_formal

[files]
../rtl/sph_wdrr_arb.sv
sph_wdrr_arb_formal.sv
