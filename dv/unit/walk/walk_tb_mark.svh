// Answer-only mark of walk requests

task automatic t_mark_accept();
  fail("mark_accept is not written yet");
endtask
