// Failure, reconstruction, wear and statistics tests

task automatic run_fault_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
