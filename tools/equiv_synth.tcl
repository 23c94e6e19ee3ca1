# Synthesis with inner stages

# Take the stages folder, then pass the other words on
# The stages guide the equivalence checker and leave the netlist as it is.
if {[lindex $argv 0] ne "-stages" || [llength $argv] < 2} {
  error "equiv_synth.tcl: the first words must be -stages FOLDER"
}
set stages_dir [lindex $argv 1]
set argv [lrange $argv 2 end]
file mkdir $stages_dir

rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages {*}$args -stages $::stages_dir
}

source [file join [file dirname [info script]] synth.tcl]
