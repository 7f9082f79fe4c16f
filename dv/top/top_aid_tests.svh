// Aiding and handover tests, included in tb_top

task automatic run_aid_test(string name, output bit handled);
  handled = 1;
  case (name)
    default: handled = 0;
  endcase
endtask
