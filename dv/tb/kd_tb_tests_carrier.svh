// CARRIER TESTS
// Frequency offset, phase slips, SNR estimate and LLR scale.

task automatic run_carrier_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
