# Constraints for the clock tree and its repair

source [file join [file dirname [info script]] io_reference.tcl]
source [file join [file dirname [info script]] macro_hold_margin.tcl]
