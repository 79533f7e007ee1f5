// Ring and interrupt tests

// Run the test called name if this group has it
task automatic run_tests_rings(string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
