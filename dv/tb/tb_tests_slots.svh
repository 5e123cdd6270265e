  // two jobs in flight: faults, aborts, resets and pauses of one slot while the other runs

  `include "tb_slots_ledger.svh"
  `include "tb_slots_faults.svh"
  `include "tb_slots_control.svh"

  task automatic run_slot_test(string name, output bit found);
    found = 1;
    case (name)
      "slot_build_faults": test_slot_build_faults();
      "slot_sample_faults": test_slot_sample_faults();
      "slot_both_faults": test_slot_both_faults();
      "slot_abort_pairs": test_slot_abort_pairs();
      "slot_reset_overlap": test_slot_reset_overlap();
      "slot_qchan": test_slot_qchan();
      "slot_checkpoint": test_slot_checkpoint();
      "slot_cpl_error": test_slot_cpl_error();
      default: found = 0;
    endcase
  endtask
