[gold]
read_slang {rtl}/sph_pkg.sv {rtl}/sph_lg_pkg.sv {gold} --top sph_lg_xfer
prep -top sph_lg_xfer

[gate]
read_slang {rtl}/sph_pkg.sv {rtl}/sph_lg_pkg.sv {gate} --top sph_lg_xfer
prep -top sph_lg_xfer

[match *]
gold-nomatch wait_q
gate-nomatch wait_q

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 20
engine smtbmc bitwuzla
