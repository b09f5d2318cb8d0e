// Store buffer testbench steps shared by the unit testbenches

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic fail(string reason);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("[%0d] mismatch: %s", cycle, reason);
    end
  endtask

  // Idle the commit port and the drain results
  task automatic idle_commit_and_drain();
    sq_sb_commit_valid_i = 1'b0;
    sq_sb_commit_i = '0;
    agu_sb_drain_grant_ag_i = 1'b0;
    agu_sb_drain_result_valid_wb_i = 1'b0;
    agu_sb_drain_result_wb_i = '0;
    agu_sb_drain_way_wb_i = '0;
  endtask

  // Idle the inputs, assert reset and empty the model
  task automatic enter_reset();
    drive_idle();
    rst_ni = 1'b0;
    model_reset();
  endtask

  // Hold reset for three cycles, then count cycles from zero
  task automatic reset_and_start();
    enter_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    cycle  = 0;
    $display("sb.%s: start", test_name);
  endtask
