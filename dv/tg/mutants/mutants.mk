# ============================================================================
# mutants.mk : case subsets run by the timing generator mutants
# ============================================================================

# Registers, commands, interrupts and access checks
TG_MUTANT_REGS_CASES := tg_registers tg_registers_reserved tg_irq tg_irq_race tg_start_both \
                        tg_table_busy tg_cal_registers_busy tg_err_multi tg_deskew_extremes \
                        tg_reset_midrun

# Runs, issue, results and run errors
TG_MUTANT_RUN_CASES  := smoke tg_smoke_formats tg_smoke_strobe tg_smoke_window tg_mask_keep \
                        tg_set_switch tg_random_1 tg_random_pt_1 tg_period_extremes tg_offset_max \
                        tg_underrun tg_underrun_first tg_abort tg_reset_midrun tg_two_instances \
                        tg_review_1 tg_review_2 tg_review_5 tg_review_8 tg_err_order tg_err_full \
                        tg_err_window tg_err_rob tg_err_macro_missing tg_err_macro_window \
                        tg_err_macro_spurious tg_err_after_last tg_err_abort_same_cycle tg_irq

# Calibration searches, outcomes and aborts
TG_MUTANT_CAL_CASES  := tg_cal_not_found tg_cal_no_reference tg_cal_range tg_cal_c0_fail \
                        tg_cal_abort tg_cal_two_instances tg_cal_registers_busy \
                        tg_reset_calibration

.PHONY: test-tg-regs-cases test-tg-run-cases test-tg-cal-cases

test-tg-regs-cases:
	$(TG_RUN) -j $(TG_JOBS) $(TG_MUTANT_REGS_CASES)

test-tg-run-cases:
	$(TG_RUN) -j $(TG_JOBS) $(TG_MUTANT_RUN_CASES)

test-tg-cal-cases:
	$(TG_RUN) -j $(TG_JOBS) $(TG_MUTANT_CAL_CASES)
