// Top-level tests of the network input and the vote

task automatic run_net_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    default: known = 1'b0;
  endcase
endtask
