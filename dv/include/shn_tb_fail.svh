// Unit testbench error report

// Count an error and stop after too many
function automatic void fail(input string msg);
  errors++;
  $display("[cycle %0d] ERROR: %s", cycle, msg);
  if (errors > 20) begin
    $display("TEST FAILED");
    $fatal(1, "too many errors");
  end
endfunction
