# ============================================================================
# mutants.mk : case subsets run by the pattern sequencer mutants
# ============================================================================

# Registers, run control, error record, interrupts and resets
PS_MUTANT_REGS_CASES    := ps_smoke ps_apb_access ps_irq_race ps_abort ps_reset_midrun \
                           ps_idle_results ps_start_result ps_start_results ps_review_7 \
                           ps_perr_cause0 ps_match_timeout ps_tg_error_restart \
                           ps_capture_overflow ps_stop_match_wait

# Emitter and tracker: repeats, pads, verdicts, stops and result checks
PS_MUTANT_RUN_CASES     := ps_smoke ps_repeat_trig ps_op_positions ps_one_line_bodies \
                           ps_endloop_endmatch ps_match_found ps_match_timeout ps_sync_match \
                           ps_sync_latency ps_sync_ready ps_sync_stop ps_sync_stop_wait \
                           ps_stop_local ps_stop_match_wait ps_review_1 ps_review_2 ps_review_4 \
                           ps_review_5 ps_review_7 ps_start_result ps_start_results \
                           ps_tg_error_restart ps_abort ps_perr_cause0 ps_random_1 ps_random_2 \
                           ps_stop_after_start

# Fail counts, pin counts and capture entries
PS_MUTANT_CAPTURE_CASES := ps_smoke ps_match_found ps_match_timeout ps_stop_local ps_random_1 \
                           ps_random_3 ps_capture_overflow ps_capture_entries ps_target_fail

# Cases run side by side within one mutant
PS_MUTANT_JOBS ?= 2

.PHONY: test-ps-regs-cases test-ps-run-cases test-ps-capture-cases

test-ps-regs-cases:
	$(PS_RUN) -j $(PS_MUTANT_JOBS) $(PS_MUTANT_REGS_CASES)

test-ps-run-cases:
	$(PS_RUN) -j $(PS_MUTANT_JOBS) $(PS_MUTANT_RUN_CASES)

test-ps-capture-cases:
	$(PS_RUN) -j $(PS_MUTANT_JOBS) $(PS_MUTANT_CAPTURE_CASES)
