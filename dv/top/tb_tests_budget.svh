// symbol budget and iteration runs, included in tb_top

task automatic run_budget_test(output bit handled);
  handled = 1'b0;
endtask
