# Output ports reached from inputs through logic, run as: yosys -c syn/port_paths.tcl
#
# The design is read, flattened and left at word level. We follow the fan-out of the inputs through
# every cell but registers, memory write ports and the listed macros, whose outputs change only at
# a clock edge. Any other cell is crossed from every input to every output, so an unknown cell or a
# synchronous memory read can only add paths. The design is refused if the reset reaches an output
# port, or if an input other than the clock and the reset reaches an output not in the list.
yosys -import

foreach name {PATHS_TOP PATHS_FILELIST PATHS_PORTS PATHS_MACROS PATHS_PARAMS PATHS_CLOCK
    PATHS_RESET PATHS_COMB_OUTPUTS} {
    if {![info exists ::env($name)]} {
        puts stderr "port_paths.tcl: $name is not set"
        exit 2
    }
}
set top $::env(PATHS_TOP)
set clock $::env(PATHS_CLOCK)
set reset $::env(PATHS_RESET)

set read_options [list --top $top --empty-blackboxes]
foreach param $::env(PATHS_PARAMS) {
    lappend read_options -G $param
}
read_slang {*}$::env(PATHS_PORTS) -f $::env(PATHS_FILELIST) {*}$read_options

hierarchy -top $top
yosys proc
flatten
opt_clean

# Registers of every kind, memory write ports and the macros stop the cone
set stops {$dff $dffe $adff $adffe $sdff $sdffe $sdffce $aldff $aldffe $dffsr $dffsre $sr
    $dlatch $adlatch $dlatchsr $ff $memwr $memwr_v2}
foreach macro $::env(PATHS_MACROS) {
    lappend stops $macro
}
set rule "-[join $stops ,]"

# The reset must reach at least one asynchronous reset pin, or the check proves nothing
select -assert-count 1 w:$clock
select -assert-count 1 w:$reset
select -assert-min 1 w:$reset %co1:+\[ARST,ALOAD\] t:\$adff t:\$adffe t:\$aldff t:\$aldffe %u %u %u %i

# Reset
select -set reset_reached w:$reset %co*:$rule o:* %i
log "port_paths: output ports of $top reached from $reset through logic:"
select -list @reset_reached
select -assert-none @reset_reached
log "port_paths: $top: no output port depends on $reset through logic"

# Other inputs, against the outputs that the interface document lists
select -set inputs i:* w:$clock %d w:$reset %d
select -set comb_reached @inputs %co*:$rule o:* %i
log "port_paths: output ports of $top reached from other inputs through logic:"
select -list @comb_reached
set allowed {}
foreach port $::env(PATHS_COMB_OUTPUTS) {
    select -assert-count 1 o:$port
    lappend allowed o:$port
}
if {[llength $allowed] > 0} {
    select -assert-none @comb_reached {*}$allowed {*}[lrepeat [expr {[llength $allowed] - 1}] %u] %d
} else {
    select -assert-none @comb_reached
}
log "port_paths: $top: only the listed outputs depend on inputs through logic"
