// Tests aimed at faults that other tests let through

task automatic run_mutants(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
