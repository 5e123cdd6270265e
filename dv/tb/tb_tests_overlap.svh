  // two jobs in flight: streams, the region rule, chains and readback under a build

  task automatic run_overlap_test(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
