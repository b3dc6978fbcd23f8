task automatic run_flit_test(output bit found);
  found = 1;
  case (test_name)
    default: found = 0;
  endcase
endtask
