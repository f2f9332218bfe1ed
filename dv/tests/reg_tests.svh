// Registers, predictor restore and region boundaries tests

// dispatch
task automatic run_reg_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    default: found = 1'b0;
  endcase
endtask
