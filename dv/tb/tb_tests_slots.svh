  // two jobs in flight: faults, aborts, resets and pauses of one slot while the other runs

  task automatic run_slot_test(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
