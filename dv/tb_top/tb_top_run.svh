// Test dispatch

task automatic run_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "track_sw_loops": test_track_sw_loops();
    "latch_one_index": test_latch_one_index();
    "conservation_long": test_conservation_long();
    "full_load_64": test_full_load_64();
    "record_latency": test_record_latency();
    "record_slow_axi": test_record_slow_axi();
    "codes": test_codes();
    "corner_epoch_edge": test_corner_epoch_edge();
    "corner_rate_epoch": test_corner_rate_epoch();
    "corner_prn_reprogram": test_corner_prn_reprogram();
    "corner_fe_overflow": test_corner_fe_overflow();
    "corner_ring_overflow": test_corner_ring_overflow();
    "host_next_visit": test_host_next_visit();
    "host_command_race": test_host_command_race();
    "corner_data_bit": test_corner_data_bit();
    "time_mark_pulse": test_time_mark_pulse();
    "reset_fe_alone": test_reset_fe_alone();
    "reset_core_alone": test_reset_core_alone();
    "fe_reset_pending": test_fe_reset_pending();
    "fe_reset_merge": test_fe_reset_merge();
    "host_commit_pending": test_host_commit_pending();
    "core_reset_traffic": test_core_reset_traffic();
    "quiesce_reset": test_quiesce_reset();
    "core_reset_pulse": test_core_reset_pulse();
    "ring_full": test_ring_full();
    "queue_full": test_queue_full();
    "error_response": test_error_response();
    "backpressure": test_backpressure();
    "registers": test_registers();
    "acq_search_small": test_acq_search_small();
    "acq_cycles": test_acq_cycles();
    "acq_capture_lost": test_acq_capture_lost();
    "acq_busy": test_acq_busy();
    "acq_abort": test_acq_abort();
    "acq_no_signal": test_acq_no_signal();
    "acq_doppler_edges": test_acq_doppler_edges();
    "acq_phase_edges": test_acq_phase_edges();
    "acq_detect": test_acq_detect();
    "acq_throughput": test_acq_throughput();
    "acq_capture_busy": test_acq_capture_busy();
    "acq_index_wide": test_acq_index_wide();
    "acq_fe_restart": test_acq_fe_restart();
    "acq_segment": test_acq_segment();
    "acq_segment_rules": test_acq_segment_rules();
    "acq_memory_codes": test_acq_memory_codes();
    "acq_capture_arm_edge": test_acq_capture_arm_edge();
    "acq_capture_gap_start": test_acq_capture_gap_start();
    "acq_segment_refused": test_acq_segment_refused();
    "acq_segment_accepted": test_acq_segment_accepted();
    "acq_handover": test_acq_handover();
    "acq_handover_segment": test_acq_handover_segment();
    "acq_dump_image": test_acq_dump_image();
    "acq_dump_refused": test_acq_dump_refused();
    "acq_dump_load": test_acq_dump_load();
    "cn0_short": test_cn0_short();
    "realign_four": test_realign_four();
    "realign_five": test_realign_five();
    "lock_recovery": test_lock_recovery();
    "pull_in_sweep_short": test_pull_in_sweep_short();
    "acq_capture_too_fast": test_acq_capture_too_fast();
    "acq_dump_error": test_acq_dump_error();
    "acq_dump_resets": test_acq_dump_resets();
    "acq_dump_slow_axi": test_acq_dump_slow_axi();
    "acq_noise_lags": test_acq_noise_lags();
    "acq_segment_start_race": test_acq_segment_start_race();
    "fe_restart_block0": test_fe_restart_block0();
    "power_up_block0": test_power_up_block0();
    "reset_overlap_block0": test_reset_overlap_block0();
    "fe_reset_owed": test_fe_reset_owed();
    "fe_reset_owed_hw": test_fe_reset_owed_hw();
    "fe_reset_merge_three": test_fe_reset_merge_three();
    "fe_reset_loop_pending": test_fe_reset_loop_pending();
    "acq_capture_shifts": test_acq_capture_shifts();
    "acq_capture_stopped": test_acq_capture_stopped();
    "acq_capture_slot_busy": test_acq_capture_slot_busy();
    "acq_capture_restart", "data_bit_interval": run_cover_test(name);
    default: begin
      bit found;
      run_sweep_test(name, found);
      if (!found) fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
