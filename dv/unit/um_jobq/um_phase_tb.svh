// Phases, progress and errors of a queue testbench

  longint      cycle;
  longint      last_progress;
  int unsigned errors;
  int unsigned phase_errors;
  int unsigned phases_passed;
  int unsigned phases_failed;
  string       phase_name;

  function automatic void fail(string text);
    errors++;
    if (errors <= PRINT_LIMIT) begin
      $error("%s: cycle %0d: %s", TB_NAME, cycle, text);
    end
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Count the phase as passed or failed, with the progress so far
  task automatic close_phase(string progress);
    if (errors == phase_errors) begin
      phases_passed++;
      $display("%s: phase %s passed at cycle %0d, %s so far", TB_NAME, phase_name, cycle,
               progress);
    end else begin
      phases_failed++;
      $display("%s: phase %s failed with %0d errors", TB_NAME, phase_name, errors - phase_errors);
    end
  endtask

  // Print the phase counts, with an error line if any check failed
  task automatic report_phases();
    if (errors == 0 && phases_failed == 0) begin
      $display("%s: %0d passed, 0 failed", TB_NAME, phases_passed);
    end else begin
      $error("%s: %0d errors", TB_NAME, errors);
      $display("%s: %0d passed, %0d failed", TB_NAME, phases_passed, phases_failed);
    end
  endtask
