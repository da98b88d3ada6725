// acquisition and sampling-clock runs, included in tb_top

task automatic run_acq_test(output bit handled);
  handled = 1'b0;
endtask
