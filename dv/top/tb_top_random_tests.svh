// Random and liveness tests

// Run the named test if it belongs here
task automatic run_random_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
