// Port activation tests

// Run the test called name if this group has it
task automatic run_tests_ports(string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
