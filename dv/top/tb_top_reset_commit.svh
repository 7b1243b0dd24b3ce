// Core reset with a commit in flight

// Wait for a commit state bit, polling COMMIT_STATUS
task automatic wait_commit_state(input int state, input string what);
  int status;
  longint start = cycle;
  do begin
    read_value(map_offset_of("COMMIT_STATUS"), status);
    if (cycle - start > 4 * BLOCKS_PER_SF + 1000) begin
      expect_that(1'b0, {what, " never seen"});
      return;
    end
  end while ((status & state) == 0);
endtask

// Reset the core while a window commit is pending, then while it travels, and relock each time
task automatic run_reset_commit();
  string reason;
  int status, sf, value;
  int busy;
  bit err;
  reset_port_check = 1'b1;
  channel_on = 1'b1;
  reset_all();
  program_receiver(0);
  wait_lock(400000);
  check_traffic(1, reason);
  expect_that(reason == "", {"traffic before the resets: ", reason});
  busy = map_value("STATUS_PENDING") | map_value("STATUS_STAGED") | map_value("STATUS_TRAVEL");

  for (int stage = 0; stage < 2; stage++) begin
    string state;
    if (stage == 0) state = "pending";
    else state = "travelling";

    // Arm a change of A from 96 to 64 three superframes ahead
    write_expect(map_offset_of("IRQ_STATUS"), map_value("IRQ_ALL"), 1'b0, "IRQ_STATUS clear");
    write_expect(map_offset_of("CFG_MODE"), 1 << map_value("CPR_A_SHIFT"), 1'b0, "CFG_MODE");
    read_value(map_offset_of("SF_COUNT"), sf);
    write_expect(map_offset_of("COMMIT_SF"), sf + 3, 1'b0, "arm");
    if (stage == 0) wait_commit_state(map_value("STATUS_PENDING"), "pending commit");
    else wait_commit_state(map_value("STATUS_TRAVEL"), "travelling commit");

    // Reset the core group alone while the channel runs
    $display("[%0d] core reset with the commit for superframe %0d %s", cycle, sf + 3, state);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    release_at_setup = 1;
    apb_timed(-1, 1'b0, map_offset_of("COMMIT_STATUS"), 0, 4'h0, value, err);
    $display("[%0d] access in the first cycle after release: data %h, PSLVERR %0d", cycle, value,
             err);
    expect_that(err && value == 0, "access in the first cycle after release was served");

    // Let the old commit's superframe and travel pass, then check nothing of it is left
    repeat (4 * BLOCKS_PER_SF) @(posedge clk);
    read_value(map_offset_of("COMMIT_STATUS"), status);
    expect_that((status & (busy | map_value("STATUS_FIRST_LOCK"))) == 0,
                $sformatf("COMMIT_STATUS %h after the core reset", status));
    read_expect(map_offset_of("COMMIT_SF"), 0, "COMMIT_SF after the core reset");
    read_expect(map_offset_of("CFG_MODE"), 0, "CFG_MODE after the core reset");
    read_expect(map_offset_of("CFG_MODE") + map_value("STG_OFFSET"), 0,
                "staged CFG_MODE after the core reset");
    read_value(map_offset_of("IRQ_STATUS"), status);
    expect_that((status & map_value("IRQ_COMMIT_DONE")) == 0,
                "the commit armed before the core reset completed after it");
    expect_that(!m_axis_tvalid, "LLR output valid after the core reset");

    // Relock from cold start and judge the stream again
    missing_blocks = 0;
    tb_ber_restart(ber);
    program_receiver(0);
    wait_lock(400000);
    check_traffic(superframes, reason);
    expect_that(reason == "", {"traffic after the relock: ", reason});
    $display("[%0d] reset with the commit %s done, %0d failed checks", cycle, state,
             check_failures);
  end

  reason = flow_reason();
  finish(reason == "", reason);
endtask
