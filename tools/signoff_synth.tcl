# Synthesis with the inner stages kept for the equivalence checker
# Arguments: those of synth.tcl, then the stages folder

lassign $argv top file_list sdc out stages

# Add the stages to the flow's own synthesis call, so that the netlist is the one of make synth
rename synthesize synthesize_flow
proc synthesize {args} {
  synthesize_flow {*}$args -stages $::stages
}

source [file join [file dirname [info script]] synth.tcl]
