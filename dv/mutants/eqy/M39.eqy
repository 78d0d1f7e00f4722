[gold]
read_slang {rtl}/sph_pkg.sv {rtl}/sph_rs_pkg.sv {rtl}/sph_wdrr_arb.sv {gold} --top sph_rs_select
prep -top sph_rs_select

[gate]
read_slang {rtl}/sph_pkg.sv {rtl}/sph_rs_pkg.sv {rtl}/sph_wdrr_arb.sv {gate} --top sph_rs_select
prep -top sph_rs_select

[match *]

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
