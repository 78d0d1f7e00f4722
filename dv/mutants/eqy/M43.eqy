[gold]
read_slang --unroll-limit=1000000 {rtl}/sph_pkg.sv {gold} --top sph_xlu_gather
prep -top sph_xlu_gather

[gate]
read_slang --unroll-limit=1000000 {rtl}/sph_pkg.sv {gate} --top sph_xlu_gather
prep -top sph_xlu_gather

[match *]

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
