// Top-level flush tests

static task automatic run_flush_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
