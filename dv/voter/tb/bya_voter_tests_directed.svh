// ============================================================================
// bya_voter_tests_directed.svh : directed tests of the sensor voter
// ============================================================================

  // ==========================================================================
  // Smoke
  // ==========================================================================
  task automatic test_directed_smoke();
    bya_voter_sensor_t sensor;

    for (int g = 0; g < GROUPS; g++) set_truth(g, 1000 * (g + 1));
    sensor       = sensor_default();
    sensor.noise = 4;
    for (int c = 0; c < CHANNELS; c++) set_sensor(c, sensor);

    set_ctrl(1'b1, 1'b1);
    repeat (4) begin
      frame_sync_pulse();
      wait_frames(1);
    end
    dump_compare();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task automatic run_directed(input string name, output bit found);
    found = 1'b1;
    case (name)
      "directed_smoke": test_directed_smoke();
      default:          found = 1'b0;
    endcase
  endtask
