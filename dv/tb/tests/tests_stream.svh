// Stream table tests

// Run the test called name if this group has it
task automatic run_tests_stream(string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
