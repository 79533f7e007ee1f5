// Cross-tap matching tests

// Run the test called name if this group has it
task automatic run_tests_xtap(string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
