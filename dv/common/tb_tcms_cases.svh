// Reached cases and failures of a unit testbench

  // The including testbench declares cycles before this include
  int unsigned hits[string];

  // Report a failure with its cycle
  function automatic void fail(string text);
    $error("cycle %0d: %s", cycles, text);
    errors++;
  endfunction

  // Count a reached case
  function automatic void hit(string name);
    if (hits.exists(name)) begin
      hits[name]++;
    end else begin
      hits[name] = 1;
    end
  endfunction

  // Print every reached case with its count
  function automatic void report_hits(string heading);
    $display("%s:", heading);
    foreach (hits[name]) begin
      $display("  %s: %0d", name, hits[name]);
    end
  endfunction
