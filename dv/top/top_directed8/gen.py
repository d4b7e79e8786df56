#!/usr/bin/env python3
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(root / "dv/model"))

import directed  # noqa: E402

CASES = {
    "phase_step": "top_dir_phase_step_16qam",
    "slip_pilot": "top_dir_slip_pilot_16qam",
    "relock": "top_dir_relock_16qam",
    "relock_noise": "top_dir_relock_noise_16qam",
    "halve_s": "top_dir_halve_s_16qam",
    "commit_m": "top_dir_commit_m_16qam",
    "deletion": "top_dir_deletion_qpsk",
    "seed_commit": "top_dir_seed_commit_16qam",
    "seed_foreign": "top_dir_seed_foreign_16qam",
    "foe_plus2g": "top_dir_foe_plus2g_16qam",
    "foe_minus2g": "top_dir_foe_minus2g_16qam",
    "accept64": "top_dir_accept_64qam",
    "accept_qpsk": "top_dir_accept_qpsk",
    "qpsk_erasure": "top_dir_qpsk_erasure",
    "iq_adaptive": "top_dir_iq_adaptive_16qam",
    "iq_frozen": "top_dir_iq_frozen_16qam",
    "reset64": "top_dir_reset_64qam",
    "tail_mid": "top_dir_tail_mid_16qam",
    "tail_last": "top_dir_tail_last_16qam",
    "tail_mid_qpsk": "top_dir_tail_mid_qpsk",
    "tail_last_qpsk": "top_dir_tail_last_qpsk",
    "tail_end": "top_dir_tail_end_16qam",
    "slip_last_pilot_qpsk": "top_dir_slip_last_pilot_qpsk",
    "head_confirm": "top_dir_head_confirm_16qam",
    "head_confirm_qpsk": "top_dir_head_confirm_qpsk",
    "head_confirm_n4": "top_dir_head_confirm_n4_16qam",
    "drop_first": "top_dir_drop_first_16qam",
    "unlocked_commit_m": "top_dir_unlocked_commit_m_16qam",
    "unlocked_commit_s": "top_dir_unlocked_commit_s_16qam",
    "jump": "top_dir_jump_16qam",
    "seed_change": "top_dir_seed_change_16qam",
    "seed_jump": "top_dir_seed_jump_16qam",
    "level_qpsk": "top_dir_level_qpsk",
    "stress_lock_qpsk": "top_dir_stress_lock_qpsk",
    "stress_step_qpsk": "top_dir_stress_step_qpsk",
    "stress_delete_16qam": "top_dir_stress_delete_16qam",
    "stress_steady_64qam": "top_dir_stress_steady_64qam",
    "stress_late_qpsk": "top_dir_stress_late_qpsk",
    "stress_jump_qpsk": "top_dir_stress_jump_qpsk",
    "stress_relock_qpsk": "top_dir_stress_relock_qpsk",
    "stress_alias_16qam": "top_dir_stress_alias_16qam",
    "alias_track": "top_dir_alias_track_16qam",
    "alias_fail": "top_dir_alias_fail_16qam",
    "alias_retry": "top_dir_alias_retry_16qam",
    "stress_drift_64qam": "top_dir_stress_drift_64qam",
    "stress_foreign_64qam": "top_dir_stress_foreign_64qam",
    "stress_insert_qpsk": "top_dir_stress_insert_qpsk",
    "insert_move_qpsk": "top_dir_insert_move_qpsk",
    "shift_turn_qpsk": "top_dir_shift_turn_qpsk",
    "stress_agree_16qam": "top_dir_stress_agree_16qam",
    "slip_last_lane": "top_dir_slip_last_lane_16qam",
    "slip_unclean_next": "top_dir_slip_unclean_next_16qam",
    "shift_moved_qpsk": "top_dir_shift_moved_qpsk",
    "shift_moved_rule_qpsk": "top_dir_shift_moved_rule_qpsk",
    "shift_whole_qpsk": "top_dir_shift_whole_qpsk",
    "shift_whole_moved_qpsk": "top_dir_shift_whole_moved_qpsk",
    "stress_track_64qam": "top_dir_stress_track_64qam",
    "stress_trend_64qam": "top_dir_stress_trend_64qam",
    "stress_turn_qpsk": "top_dir_stress_turn_qpsk",
    "stress_cut_qpsk": "top_dir_stress_cut_qpsk",
    "stress_pull_qpsk": "top_dir_stress_pull_qpsk",
    "stress_jump_64qam": "top_dir_stress_jump_64qam",
    "jump_reach_64qam": "top_dir_jump_reach_64qam",
    "c_wrap": "top_dir_c_wrap_16qam",
    "verify_hit": "top_dir_verify_hit_qpsk",
    "foe_bound_second": "top_dir_foe_bound_second_qpsk",
    "foe_hit_stale": "top_dir_foe_hit_stale_qpsk",
    "foe_hit_busy": "top_dir_foe_hit_busy_qpsk",
    "range_kp3_qpsk": "top_dir_range_kp3_qpsk",
    "range_kp6_16qam": "top_dir_range_kp6_16qam",
    "range_kp5_64qam": "top_dir_range_kp5_64qam",
    "range_ki12_64qam": "top_dir_range_ki12_64qam",
    "range_skew_mu4_qpsk": "top_dir_range_skew_mu4_qpsk",
    "range_skew_mu5_64qam": "top_dir_range_skew_mu5_64qam",
    "range_ki8_qpsk": "top_dir_range_ki8_qpsk",
    "range_ki13_qpsk": "top_dir_range_ki13_qpsk",
    "range_ki15_16qam": "top_dir_range_ki15_16qam",
    "range_iq_mu4_qpsk": "top_dir_range_iq_mu4_qpsk",
    "range_iq_mu5_64qam": "top_dir_range_iq_mu5_64qam",
    "range_skew_mu15_qpsk": "top_dir_range_skew_mu15_qpsk",
    "range_iq_mu11_16qam": "top_dir_range_iq_mu11_16qam",
    "head_step64": "top_dir_head_step_64qam",
    "head_step64_single": "top_dir_head_step_single_64qam",
    "head_step1_64": "top_dir_head_step1_64qam",
    "head_step3_64": "top_dir_head_step3_64qam",
    "head_step16": "top_dir_head_step_16qam",
    "head_step_qpsk": "top_dir_head_step_qpsk",
    "head_step_2g_64": "top_dir_head_step_2g_64qam",
    "head_step_m1g5_64": "top_dir_head_step_m1g5_64qam",
    "head_step_imp64": "top_dir_head_step_imp_64qam",
    "zero_return": "top_dir_zero_return_qpsk",
    "noise_return": "top_dir_noise_return_qpsk",
    "step_pull_64qam": "top_dir_step_pull_64qam",
    "step_end_pull_64qam": "top_dir_step_end_pull_64qam",
    "step_gap_16qam": "top_dir_step_gap_16qam",
    "step_relock_16qam": "top_dir_step_relock_16qam",
    "silence_qpsk": "top_dir_silence_qpsk",
    "silence_n8_qpsk": "top_dir_silence_n8_qpsk",
    "silence_noise_qpsk": "top_dir_silence_noise_qpsk",
}

# the frozen-C run reports its penalty against the adaptive run
REFERENCE = {"iq_frozen": "iq_adaptive"}

out = Path(sys.argv[1])
only = set(sys.argv[2:])
metas = {}
for name, case in CASES.items():
    if only and name not in only:
        continue
    reference = metas.get(REFERENCE.get(name))
    metas[name] = directed.build(case, out / name, 8, reference, count_erasures=True, foe_words=True)
    print(name, " ".join(f"{key}={value}" for key, value in metas[name].items()), flush=True)
