package ewh_tests_pkg;
  import ewh_pkg::*;
  import ewh_tb_pkg::*;

  `include "test_random.svh"
  `include "test_registers.svh"
  `include "test_corner.svh"
  `include "test_review.svh"
  `include "test_perf.svh"
  `include "test_reset.svh"
  `include "test_older_wins.svh"
  `include "test_hazard.svh"
  `include "test_isolation.svh"
  `include "test_device.svh"
  `include "test_coverage.svh"
  `include "test_abort_timing.svh"
  `include "test_abort_late.svh"
  `include "test_dr34.svh"
  `include "test_predictor.svh"
  `include "test_ecc.svh"
  `include "test_ecc_lost.svh"
  `include "test_tag_scrub.svh"
  `include "ewh_way_backdoor.svh"
  `include "test_retire.svh"
  `include "test_retire_cases.svh"
  `include "ewh_tag_stuck.svh"
  `include "test_tag_fatal.svh"
  `include "test_tag_stuck.svh"
  `include "test_tag_stuck_drain.svh"
  `include "test_tag_lost_random.svh"
  `include "test_tag_lost_control.svh"

  function automatic ewh_test make_test(string name, ewh_env env);
    ewh_test retire_test = make_retire_test(name, env);
    ewh_test case_test = make_retire_case_test(name, env);
    ewh_test lost_test = make_tag_lost_test(name, env);
    ewh_test drain_test = make_tag_stuck_drain_test(name, env);
    ewh_test lost_random_test = make_tag_lost_random_test(name, env);
    ewh_test lost_control_test = make_tag_lost_control_test(name, env);
    if (retire_test != null) return retire_test;
    if (case_test != null) return case_test;
    if (lost_test != null) return lost_test;
    if (drain_test != null) return drain_test;
    if (lost_random_test != null) return lost_random_test;
    if (lost_control_test != null) return lost_control_test;
    case (name)
      "smoke": begin
        test_smoke test = new(env);
        return test;
      end
      "ecc_corrected_load_port0": begin
        test_ecc_corrected_load test = new(env, 0);
        return test;
      end
      "ecc_corrected_load_port1": begin
        test_ecc_corrected_load test = new(env, 1);
        return test;
      end
      "ecc_uncorrected_plain": begin
        test_ecc_uncorrected_plain test = new(env);
        return test;
      end
      "ecc_uncorrected_tx": begin
        test_ecc_uncorrected_tx test = new(env);
        return test;
      end
      "ecc_poison_snoop": begin
        test_ecc_poison_transfer test = new(env, 0);
        return test;
      end
      "ecc_poison_writeback": begin
        test_ecc_poison_transfer test = new(env, 1);
        return test;
      end
      "ecc_poison_fill": begin
        test_ecc_poison_fill test = new(env);
        return test;
      end
      "ecc_store_clears_poison": begin
        test_ecc_store_clears_poison test = new(env);
        return test;
      end
      "ecc_inject_register": begin
        test_ecc_inject_register test = new(env);
        return test;
      end
      "ecc_log_overflow": begin
        test_ecc_log_overflow test = new(env);
        return test;
      end
      "ecc_reset_first_access": begin
        test_ecc_reset_first_access test = new(env);
        return test;
      end
      "ecc_dirty_line_kept": begin
        test_ecc_dirty_line_kept test = new(env);
        return test;
      end
      "ecc_scrub_clean_refetch": begin
        test_ecc_scrub_clean_refetch test = new(env);
        return test;
      end
      "ecc_scrub_read_sets": begin
        test_ecc_scrub_read_sets test = new(env, 0);
        return test;
      end
      "ecc_scrub_read_sets_older": begin
        test_ecc_scrub_read_sets test = new(env, 1);
        return test;
      end
      "ecc_scrub_load_stream": begin
        test_ecc_scrub_load_stream test = new(env);
        return test;
      end
      "ecc_dr35_own_load": begin
        test_ecc_dr35 test = new(env, 0, 0);
        return test;
      end
      "ecc_dr35_other_thread": begin
        test_ecc_dr35 test = new(env, 1, 0);
        return test;
      end
      "ecc_dr35_other_thread_older": begin
        test_ecc_dr35 test = new(env, 1, 1);
        return test;
      end
      "ecc_clean_line_exclusive": begin
        test_ecc_clean_line test = new(env, 0);
        return test;
      end
      "ecc_clean_line_shared": begin
        test_ecc_clean_line test = new(env, 1);
        return test;
      end
      "ecc_two_threads_plain_load": begin
        test_ecc_two_threads test = new(env, FinderPlainLoad, 0);
        return test;
      end
      "ecc_two_threads_plain_load_older": begin
        test_ecc_two_threads test = new(env, FinderPlainLoad, 1);
        return test;
      end
      "ecc_two_threads_tx_load": begin
        test_ecc_two_threads test = new(env, FinderTxLoad, 0);
        return test;
      end
      "ecc_two_threads_tx_load_older": begin
        test_ecc_two_threads test = new(env, FinderTxLoad, 1);
        return test;
      end
      "ecc_two_threads_snoop": begin
        test_ecc_two_threads test = new(env, FinderSnoop, 0);
        return test;
      end
      "ecc_two_threads_snoop_older": begin
        test_ecc_two_threads test = new(env, FinderSnoop, 1);
        return test;
      end
      "ecc_two_threads_clean_snoop": begin
        test_ecc_two_threads test = new(env, FinderCleanSnoop, 0);
        return test;
      end
      "ecc_two_threads_eviction": begin
        test_ecc_two_threads test = new(env, FinderEviction, 0);
        return test;
      end
      "ecc_two_threads_eviction_older": begin
        test_ecc_two_threads test = new(env, FinderEviction, 1);
        return test;
      end
      "ecc_two_threads_write_clean": begin
        test_ecc_two_threads test = new(env, FinderWriteClean, 0);
        return test;
      end
      "ecc_two_threads_write_clean_older": begin
        test_ecc_two_threads test = new(env, FinderWriteClean, 1);
        return test;
      end
      "ecc_two_threads_write_set_load": begin
        test_ecc_two_threads test = new(env, FinderWriteSetLoad, 0);
        return test;
      end
      "ecc_scrub_install_corrected": begin
        test_ecc_scrub_install test = new(env, InstallCorrected);
        return test;
      end
      "ecc_scrub_install_lost_clean": begin
        test_ecc_scrub_install test = new(env, InstallLostClean);
        return test;
      end
      "ecc_scrub_install_lost_dirty": begin
        test_ecc_scrub_install test = new(env, InstallLostDirty);
        return test;
      end
      "ecc_dr40_read_sets": begin
        test_ecc_dr40_read_sets test = new(env, 0);
        return test;
      end
      "ecc_dr40_read_sets_older": begin
        test_ecc_dr40_read_sets test = new(env, 1);
        return test;
      end
      "ecc_scrub_queue_full": begin
        test_ecc_scrub_queue_full test = new(env);
        return test;
      end
      "ecc_tag_flip": begin
        test_ecc_tag_flip test = new(env);
        return test;
      end
      "tag_load_port0": begin
        test_tag_load test = new(env, 0, 9);
        return test;
      end
      "tag_load_port1": begin
        test_tag_load test = new(env, 1, TagWidth + 3);
        return test;
      end
      "tag_read_bit_port0": begin
        test_tag_read_bit test = new(env, 0);
        return test;
      end
      "tag_read_bit_port1": begin
        test_tag_read_bit test = new(env, 1);
        return test;
      end
      "tag_fill": begin
        test_tag_fill test = new(env);
        return test;
      end
      "tag_drain": begin
        test_tag_drain test = new(env);
        return test;
      end
      "tag_snoop": begin
        test_tag_snoop test = new(env, 0);
        return test;
      end
      "tag_snoop_older": begin
        test_tag_snoop test = new(env, 1);
        return test;
      end
      "tag_control_uncorrectable": begin
        test_tag_uncorrectable test = new(env, 0);
        return test;
      end
      "tag_two_copies_uncorrectable": begin
        test_tag_uncorrectable test = new(env, 1);
        return test;
      end
      "tag_scrub_install": begin
        test_tag_scrub_install test = new(env);
        return test;
      end
      "tag_inject": begin
        test_tag_inject test = new(env);
        return test;
      end
      "tag_retry_bound_load": begin
        test_tag_retry_bound test = new(env, 0);
        return test;
      end
      "tag_retry_bound_snoop": begin
        test_tag_retry_bound test = new(env, 1);
        return test;
      end
      "tag_flip_coherence_random": begin
        test_coherence_random test = new(env);
        return test;
      end
      "tag_flip_tx_random", "tag_flip_tx_random_2": begin
        test_tx_random test = new(env, 0);
        return test;
      end
      "ecc_flip_coherence_random": begin
        test_coherence_random test = new(env);
        return test;
      end
      "ecc_flip_tx_random", "ecc_flip_tx_random_copy": begin
        test_tx_random test = new(env, 0);
        return test;
      end
      "coherence_random": begin
        test_coherence_random test = new(env);
        return test;
      end
      "coherence_random_2": begin
        test_coherence_random test = new(env);
        return test;
      end
      "tx_random_2", "tx_random_late_ownership": begin
        test_tx_random test = new(env, 0);
        return test;
      end
      "tx_random": begin
        test_tx_random test = new(env, 0);
        return test;
      end
      "tx_random_spill": begin
        test_tx_random test = new(env, 1);
        return test;
      end
      "tx_capacity_abort": begin
        test_tx_capacity test = new(env, 0);
        return test;
      end
      "tx_capacity_spill": begin
        test_tx_capacity test = new(env, 1);
        return test;
      end
      "apb_registers": begin
        test_apb_registers test = new(env);
        return test;
      end
      "corner_snoop_pending_fill": begin
        test_corner_snoop_pending_fill test = new(env);
        return test;
      end
      "corner_dirty_before_begin": begin
        test_corner_dirty_before_begin test = new(env);
        return test;
      end
      "corner_abort_fill_writeback": begin
        test_corner_abort_fill_writeback test = new(env);
        return test;
      end
      "corner_same_core_conflict": begin
        test_corner_same_core_conflict test = new(env);
        return test;
      end
      "corner_same_core_conflict_2": begin
        test_corner_same_core_conflict test = new(env);
        return test;
      end
      "corner_signature": begin
        test_corner_signature test = new(env);
        return test;
      end
      "dr1_snoop_aborts_writer": begin
        test_dr1_snoop_aborts_writer test = new(env);
        return test;
      end
      "dr2_snoop_alignment": begin
        test_dr2_snoop_alignment test = new(env);
        return test;
      end
      "dr3_abort_sweep": begin
        test_dr3_abort_sweep test = new(env);
        return test;
      end
      "dr4_two_writebacks": begin
        test_dr4_two_writebacks test = new(env);
        return test;
      end
      "dr5_commands_after_abort": begin
        test_dr5_commands_after_abort test = new(env);
        return test;
      end
      "dr11_commit_full_buffer": begin
        test_dr11_commit_full_buffer test = new(env);
        return test;
      end
      "dr12_timestamps": begin
        test_dr12_timestamps test = new(env);
        return test;
      end
      "dr13_sixteen_misses": begin
        test_dr13_sixteen_misses test = new(env);
        return test;
      end
      "sr_begin_waits_stores": begin
        test_sr_begin_waits_stores test = new(env);
        return test;
      end
      "sr_miss_waits_writeback": begin
        test_sr_miss_waits_writeback test = new(env);
        return test;
      end
      "sr_commits_behind_stores": begin
        test_sr_commits_behind_stores test = new(env);
        return test;
      end
      "sr_fills_with_upgrades": begin
        test_sr_fills_with_upgrades test = new(env);
        return test;
      end
      "sr_load_stream_fairness": begin
        test_sr_load_stream_fairness test = new(env);
        return test;
      end
      "sr_age_wrap": begin
        test_sr_age_wrap test = new(env, 0);
        return test;
      end
      "sr_age_wrap_older_wins": begin
        test_sr_age_wrap test = new(env, 1);
        return test;
      end
      "perf_load_throughput_small": begin
        test_perf_load_throughput test = new(env, 64);
        return test;
      end
      "perf_load_throughput_full": begin
        test_perf_load_throughput test = new(env, 1024);
        return test;
      end
      "perf_tx_latency": begin
        test_perf_tx_latency test = new(env);
        return test;
      end
      "reset_mid_traffic": begin
        test_reset_mid_traffic test = new(env);
        return test;
      end
      "reset_first_cycle": begin
        test_reset_first_cycle test = new(env);
        return test;
      end
      "fairness_single_16_1",
      "fairness_single_16_2",
      "fairness_single_16_3",
      "fairness_single_16_4",
      "fairness_single_16_5",
      "fairness_single_1024_1",
      "fairness_single_1024_2",
      "fairness_single_1024_3",
      "fairness_single_1024_4",
      "fairness_single_1024_5",
      "fairness_single_requester_wins",
      "fairness_all_16_1",
      "fairness_all_16_2",
      "fairness_all_16_3",
      "fairness_all_16_4",
      "fairness_all_16_5",
      "fairness_all_1024_1",
      "fairness_all_1024_2",
      "fairness_all_1024_3",
      "fairness_all_1024_4",
      "fairness_all_1024_5",
      "fairness_single_predictor_16_1",
      "fairness_single_predictor_16_2",
      "fairness_single_predictor_16_3",
      "fairness_single_predictor_16_4",
      "fairness_single_predictor_16_5",
      "fairness_single_predictor_1024_1",
      "fairness_single_predictor_1024_2",
      "fairness_single_predictor_1024_3",
      "fairness_single_predictor_1024_4",
      "fairness_single_predictor_1024_5",
      "fairness_all_predictor_16_1",
      "fairness_all_predictor_16_2",
      "fairness_all_predictor_16_3",
      "fairness_all_predictor_16_4",
      "fairness_all_predictor_16_5",
      "fairness_all_predictor_1024_1",
      "fairness_all_predictor_1024_2",
      "fairness_all_predictor_1024_3",
      "fairness_all_predictor_1024_4",
      "fairness_all_predictor_1024_5",
      "fairness_all_predictor_16_short",
      "fairness_all_predictor_1024_short",
      "fairness_all_requester_wins": begin
        test_fairness_older_wins test = new(env);
        return test;
      end
      "fairness_older_wins", "fairness_older_wins_1024": begin
        test_fairness_older_wins test = new(env);
        return test;
      end
      "dr6_looping_holder": begin
        test_dr6_looping_holder test = new(env);
        return test;
      end
      "dr7_tracker_full": begin
        test_dr7_tracker_full test = new(env);
        return test;
      end
      "older_wins_same_core": begin
        test_older_wins_same_core test = new(env);
        return test;
      end
      "dr8_cross_thread_merge": begin
        test_dr8_cross_thread_merge test = new(env);
        return test;
      end
      "isolation_way_masks": begin
        test_isolation test = new(env, 1);
        return test;
      end
      "isolation_shared_ways": begin
        test_isolation test = new(env, 0);
        return test;
      end
      "capacity_plain_fill_shared": begin
        test_capacity_plain_fill test = new(env, 0);
        return test;
      end
      "capacity_plain_fill_masked": begin
        test_capacity_plain_fill test = new(env, 1);
        return test;
      end
      "masks_overlap": begin
        test_masks_overlap test = new(env);
        return test;
      end
      "signature_fill_install": begin
        test_signature_fill test = new(env);
        return test;
      end
      "device_accesses": begin
        test_device test = new(env);
        return test;
      end
      "write_clean_commit": begin
        test_write_clean_commit test = new(env);
        return test;
      end
      "older_wins_budget_spent_plain": begin
        test_older_wins_budget_spent_plain test = new(env);
        return test;
      end
      "older_wins_budget_spent_tx": begin
        test_older_wins_budget_spent_tx test = new(env);
        return test;
      end
      "older_wins_requester_older": begin
        test_older_wins_requester_older test = new(env);
        return test;
      end
      "older_wins_holder_rereads": begin
        test_older_wins_holder_rereads test = new(env);
        return test;
      end
      "older_wins_tracker_full": begin
        test_older_wins_tracker_full test = new(env);
        return test;
      end
      "older_wins_local_load": begin
        test_older_wins_local_load test = new(env);
        return test;
      end
      "older_wins_local_store": begin
        test_older_wins_local_store test = new(env);
        return test;
      end
      "older_wins_local_fill": begin
        test_older_wins_local_fill test = new(env);
        return test;
      end
      "older_wins_policy_change": begin
        test_older_wins_policy_change test = new(env);
        return test;
      end
      "coverage_modes_random": begin
        test_modes_random test = new(env, 1, 1, 1);
        return test;
      end
      "coverage_older_wins_random": begin
        test_modes_random test = new(env, 1, 0, 0);
        return test;
      end
      "coverage_signature_hits": begin
        test_signature_hits test = new(env);
        return test;
      end
      "coverage_writeback_full": begin
        test_writeback_full test = new(env);
        return test;
      end
      "hazard_snoop_commit": begin
        test_snoop_commit test = new(env, 0);
        return test;
      end
      "hazard_snoop_commit_older": begin
        test_snoop_commit test = new(env, 1);
        return test;
      end
      "hazard_tracker_aborted": begin
        test_tracker_aborted_requesters test = new(env);
        return test;
      end
      "hazard_tx_flag_abort": begin
        test_tx_flag_after_abort test = new(env);
        return test;
      end
      "perf_load_throughput_snoops": begin
        test_perf_load_throughput test = new(env, 1024, 8);
        return test;
      end
      "abort_commit_load": begin
        test_abort_commit_point test = new(env, 0, 0);
        return test;
      end
      "abort_commit_load_older": begin
        test_abort_commit_point test = new(env, 0, 1);
        return test;
      end
      "abort_commit_drain": begin
        test_abort_commit_point test = new(env, 1, 0);
        return test;
      end
      "abort_commit_drain_older": begin
        test_abort_commit_point test = new(env, 1, 1);
        return test;
      end
      "abort_commit_fill": begin
        test_abort_commit_point test = new(env, 2, 0);
        return test;
      end
      "abort_commit_fill_older": begin
        test_abort_commit_point test = new(env, 2, 1);
        return test;
      end
      "abort_cycle_entries": begin
        test_abort_cycle_entries test = new(env);
        return test;
      end
      "abort_cycle_entries_device": begin
        test_abort_cycle_entries test = new(env, EntriesDevice);
        return test;
      end
      "abort_cycle_entries_capacity": begin
        test_abort_cycle_entries test = new(env, EntriesCapacity);
        return test;
      end
      "abort_cycle_ownership": begin
        test_abort_cycle_entries test = new(env, EntriesOwnership);
        return test;
      end
      "abort_plain_work": begin
        test_abort_plain_work test = new(env);
        return test;
      end
      "abort_load_lookup": begin
        test_abort_load_lookup test = new(env);
        return test;
      end
      "abort_stale_cancel": begin
        test_abort_stale_cancel test = new(env);
        return test;
      end
      "abort_two_causes": begin
        test_abort_two_causes test = new(env);
        return test;
      end
      "abort_late_copy": begin
        test_abort_late_copy test = new(env);
        return test;
      end
      "abort_late_fill": begin
        test_abort_late_fill test = new(env);
        return test;
      end
      "abort_late_poison": begin
        test_abort_late_poison test = new(env);
        return test;
      end
      "dr34_fill_requester_wins": begin
        test_dr34 test = new(env, 1, 0);
        return test;
      end
      "dr34_fill_older_wins": begin
        test_dr34 test = new(env, 1, 1);
        return test;
      end
      "dr34_drain_requester_wins": begin
        test_dr34 test = new(env, 0, 0);
        return test;
      end
      "dr34_drain_older_wins": begin
        test_dr34 test = new(env, 0, 1);
        return test;
      end
      "dr34_abort_cycle_write": begin
        test_dr34_abort_cycle_write test = new(env, 0);
        return test;
      end
      "dr34_drain_store_retouch": begin
        test_dr34_abort_cycle_write test = new(env, 1);
        return test;
      end
      "dr34_load_requester_wins": begin
        test_dr34_load test = new(env, 0);
        return test;
      end
      "dr34_load_older_wins": begin
        test_dr34_load test = new(env, 1);
        return test;
      end
      "tx_random_predictor", "tx_random_predictor_2": begin
        test_tx_random test = new(env, 0);
        return test;
      end
      "tx_random_spill_predictor": begin
        test_tx_random test = new(env, 1);
        return test;
      end
      "predictor_plain_writer_on": begin
        test_predictor_plain_writer test = new(env, 1);
        return test;
      end
      "predictor_plain_writer_off": begin
        test_predictor_plain_writer test = new(env, 0);
        return test;
      end
      "predictor_abandon": begin
        test_predictor_abandon test = new(env);
        return test;
      end
      "predictor_core0_thread0": begin
        test_predictor_core0_thread0 test = new(env);
        return test;
      end
      "predictor_hold_capped": begin
        test_predictor_core0_thread0 test = new(env, 16);
        return test;
      end
      "predictor_before_ack": begin
        test_predictor_before_ack test = new(env);
        return test;
      end
      "predictor_hold_interrupt": begin
        test_predictor_hold_end test = new(env, HoldEndInterrupt);
        return test;
      end
      "predictor_hold_mode_off": begin
        test_predictor_hold_end test = new(env, HoldEndModeOff);
        return test;
      end
      "predictor_hold_reset": begin
        test_predictor_hold_end test = new(env, HoldEndReset);
        return test;
      end
      "predictor_run_capacity": begin
        test_predictor_run_capacity test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
