# Synthesis and static timing with gatesyn

# Parse the words
array set opt {top "" out "" sdc "" rc "" threads 1 effort medium paths 10}
set lists {}
set libs {}
set lefs {}
foreach {key value} $argv {
    switch -- $key {
        -top - -out - -sdc - -rc - -threads - -effort - -paths {
            set opt([string range $key 1 end]) $value
        }
        -f {lappend lists $value}
        -lib {lappend libs $value}
        -lef {lappend lefs $value}
        default {error "synth.tcl: unknown option $key"}
    }
}
foreach key {top out sdc} {
    if {$opt($key) eq ""} {error "synth.tcl: -$key is required"}
}
if {[llength $lists] == 0 || [llength $libs] == 0} {
    error "synth.tcl: at least one -f and one -lib are required"
}
file mkdir $opt(out)
puts "synth: $opt(top) into $opt(out)"

# Read the file lists
set sources {}
set read_options {}
foreach list $lists {
    set channel [open $list r]
    foreach line [split [read $channel] "\n"] {
        set line [string trim $line]
        if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
            continue
        }
        if {[string match "+define+*" $line]} {
            foreach name [lrange [split $line +] 2 end] {
                if {$name ne ""} {lappend read_options -define $name}
            }
        } elseif {[string match "+incdir+*" $line]} {
            foreach folder [lrange [split $line +] 2 end] {
                if {$folder ne ""} {lappend read_options -include $folder}
            }
        } else {
            lappend sources $line
        }
    }
    close $channel
}
puts "synth: [llength $sources] sources, options {$read_options}"

# Read the libraries
# The macros' Liberty comes last in the list, as the first file sets the units.
foreach lib $libs {
    read_liberty $lib
}
foreach lef $lefs {
    read_lef $lef
}
if {$opt(rc) ne ""} {
    flow_source $opt(rc)
}

# Bar the weakest drives, scan flops and clock gates, as the platform does
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_thread_count $opt(threads)

# Read the design
# The register-file macros are instances of Liberty cells, so their
# simulation models are never read here.
read_rtl -top $opt(top) -ignore_assertions {*}$read_options $sources
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $opt(sdc)

# Build
synthesize -effort $opt(effort)

# Write reports and netlist
report_results > $opt(out)/results.rpt
report_results
report_cell_usage > $opt(out)/cells.rpt
report_memories > $opt(out)/memories.rpt
report_estimate > $opt(out)/estimate.rpt
report_check_types > $opt(out)/drv.rpt
report_checks -path_count $opt(paths) -digits 1 > $opt(out)/paths.rpt
report_checks -path_count 10000000 -format end -digits 1 > $opt(out)/endpoints.rpt
write_netlist $opt(out)/$opt(top).v
puts "synth: worst slack [worst_slack -max] ps"
