// Top-level cancel tests

static task automatic run_cancel_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
