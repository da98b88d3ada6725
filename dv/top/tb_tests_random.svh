// constrained-random and corner runs, included in tb_top

task automatic run_random_test(output bit handled);
  handled = 1'b0;
endtask
