// Power-fail and recovery tests

task automatic run_recovery_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
