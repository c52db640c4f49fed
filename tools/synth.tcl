# Llandeilo-SD synthesis, run as: gatesyn tools/synth.tcl key=value ..

array set opt {
    top      lsd_top
    filelist rtl/lsd_top.f
    sdc      syn/lsd_top.sdc
    out      build/syn/lsd_top
    libs     {}
    lefs     {}
    rc       {}
    dont_use {}
    params   {}
    threads  2
    effort   medium
    paths    20
    stages   {}
    keep     {}
    reset    rst_n
}
foreach word $argv {
    if {![regexp {^([a-z_]+)=(.*)$} $word -> key value] || ![info exists opt($key)]} {
        puts stderr "synth.tcl: unknown argument '$word'"
        exit 2
    }
    set opt($key) $value
}
if {[llength $opt(libs)] == 0} {
    puts stderr "synth.tcl: no Liberty files given"
    exit 2
}
file mkdir $opt(out)

# Libraries and layout views
set_thread_count $opt(threads)
read_liberty $opt(libs)
if {[llength $opt(dont_use)] > 0} {
    set_dont_use $opt(dont_use)
}
if {[llength $opt(lefs)] > 0} {
    read_lef $opt(lefs)
}
if {$opt(rc) ne ""} {
    flow_source $opt(rc)
}

# Sources, from the project's file list
set sources {}
set list [open $opt(filelist)]
foreach line [split [read $list] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line ne ""} {
        lappend sources $line
    }
}
close $list

# Units that keep their boundaries and the ports of the RTL, for an equivalence proof per unit
if {[llength $opt(keep)] > 0} {
    set_keep_hierarchy -in_place {*}$opt(keep)
}

set rtl_options [list -top $opt(top)]
foreach param $opt(params) {
    lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options $sources

set_design_rules -same_polarity
read_sdc $opt(sdc)

# Inner stages guide the equivalence checker and leave the netlist as it is
set synth_options [list -effort $opt(effort)]
if {$opt(stages) ne ""} {
    lappend synth_options -stages $opt(stages)
}
synthesize {*}$synth_options

# Reports
report_results > $opt(out)/results.txt
report_cell_usage -flat > $opt(out)/cells.txt
report_design_area > $opt(out)/area.txt
report_memories > $opt(out)/memories.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_checks -path_count $opt(paths) > $opt(out)/timing.txt
report_checks -path_count $opt(paths) -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    > $opt(out)/timing_internal.txt
report_checks -path_count 1000 -format end > $opt(out)/endpoints.txt
report_check_types > $opt(out)/limits.txt
report_checks -path_count 100000 -from [get_ports $opt(reset)] -to [all_outputs] \
    > $opt(out)/reset_outputs.txt
report_self_check > $opt(out)/self_check.txt

write_netlist $opt(out)/$opt(top).v
