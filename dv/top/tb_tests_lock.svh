// loss of lock, holdover and dropouts, included in tb_top

task automatic run_lock_test(output bit handled);
  handled = 1'b0;
endtask
