``cg_txv.code``
``cg_txv.users``
``cg_txv.nfft``
``c_txv_every_cycle``
``c_txv_job_end_in_check``
``c_txv_accept_at_ppdu_start``
``cg_bank.bank0_step``
``cg_bank.bank1_step``
``cg_bank.pending``
``cg_bank.active``
``cg_commit.pending``
``cg_commit.swap``
``cg_commit.shift``
``c_ppdu_muted``
``c_cancel_commit``
``c_cancel_at_commit``
``c_release_done``
``c_release_ignored``
``c_release_at_grant``
``c_grant_wait_ready``
``c_grant_wait_swap``
``c_grant_wait_named``
``c_tone_range``
``c_tone_unoccupied``
``c_tone_beyond_groups``
``c_tone_weighted``
``c_tone_muted``
``c_tone_sat``
``c_tone_gap``
``c_ppdu_start_without_tone``
``cg_job.streams``
``cg_job.users``
``cg_job.antennas``
``cg_job.single_user``
``cg_job.frobenius``
``cg_job.nfft``
``cg_job.grouping``
``cg_job.groups``
``cg_result.status``
``cg_queue.jobs``
``cg_queue.results``
``c_one_stream_eight_antennas``
``c_slot_skipped``
``c_group_singular``
``c_weight_saturated``
``c_result_after_full``
``c_flushed_take``
``c_flush_queued``
``c_take_waits_for_beats``
``c_abort_checking``
``c_abort_running``
``c_abort_at_grant``
``c_abort_at_last_write``
``c_abort_with_error``
``c_abort_ignored``
``c_axi_error_running``
``c_read_slverr``
``c_read_decerr``
``c_reads_eight``
``c_read_address_wait``
``c_read_to_4k_boundary``
``c_apb_decode_error``
``c_apb_locked_layout``
``c_apb_locked_descriptor``
``c_apb_locked_map_write``
``c_apb_locked_map_read``
``c_apb_bad_entry``
``c_doorbell_refused``
``c_doorbell_at_take``
``c_table_read_wait``
``c_table_read_wait_busy``
``c_counter_clear_at_event``
``c_fault_clear_at_event``
``c_irq_raised``
``c_reset_mid_job``
``c_reset_mid_ppdu``
``c_reset_reads_owed``
``c_first_cycle_apb``
``c_first_cycle_txv``
``c_first_cycle_tone``