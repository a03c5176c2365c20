// Property testbench rounds

// The including testbench defines property_failures() and round_counts()
int passed = 0;
int failed = 0;

// Score a round on the failures counted so far
function automatic void finish_round(input string name);
  int unsigned failures;
  failures = property_failures();
  if (failures == 0) begin
    passed++;
  end else begin
    failed++;
  end
  $display("[%0t] %s: %s, %0d property failures", $time, name, round_counts(), failures);
endfunction

// Close the run with the result line
task automatic finish_test();
  $display("%0d passed, %0d failed", passed, failed);
  $finish;
endtask
