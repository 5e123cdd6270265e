package formal_sim_pkg;

  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("property %s failed", name);
  endfunction

  // every property's trigger must have been seen at least once
  function automatic int unsigned report(string unit, string names[], int unsigned hits[]);
    int unsigned missed = 0;
    for (int i = 0; i < names.size(); i++) begin
      $display("%s %s %0d", unit, names[i], hits[i]);
      if (hits[i] == 0) begin
        missed++;
        $display("%s trigger of %s never seen", unit, names[i]);
      end
    end
    return missed;
  endfunction

endpackage
