#!/usr/bin/env python3
# ============================================================================
# figures.py : measured targets from the logs of one test run
# ============================================================================

import argparse
import os
import re
import sys

FIGURE_RE = re.compile(r"^FIGURE (\S+) (-?[\d.]+) (.+?) target (-?[\d.]+) (MET|MISSED)\s*$", re.M)
COMMIT_RE = re.compile(r"^FIGURE shadow_commit_cycles mean ([\d.]+) longest (\d+) over \d+ commits\s*$",
                       re.M)
COMMIT_LIMIT = 400

# Rows of the targets tables: test, figure, required value
ROWS = """
top_throughput                         throughput                           0.999
top_dr02_head_cache_refill             single_queue_slot_use                0.999
top_dr04_shaped_alone_in_group         dr04_slot_use                        0.999
top_dr18_class1_bank_budget            dr18_slot_use                        0.999
top_slot_drr_2q                        slot_drr_2q_slot_use                 0.999
top_slot_drr_4q                        slot_drr_4q_slot_use                 0.999
top_slot_drr_8q                        slot_drr_8q_slot_use                 0.999
top_slot_drr_2q_q2                     slot_drr_2q_slot_use                 0.999
top_slot_16_subs                       slot_16_subs_slot_use                0.999
top_slot_one_queue_after_burst         slot_one_queue_after_burst_slot_use  0.999
top_slot_enqueue_into_empty            slot_enqueue_into_empty_slot_use     0.999
top_slot_enqueue_into_empty_q2         slot_enqueue_into_empty_slot_use     0.999
top_slot_pool_exhausted                slot_pool_exhausted_slot_use         0.999
top_wake_turns_slot_use                wake_turns_slot_use                  0.999
top_wake_turns_slot_use_unshaped       wake_turns_slot_use_unshaped         0.999
top_prio_latency_idle                  prio_latency_idle                    32 cycles
top_prio_latency_loaded                prio_latency_loaded_4x25g            1,215 cycles
top_prio_latency_100g                  prio_latency_loaded_1x100g           328 cycles
top_dr16_prio_behind_jumbos            dr16_prio_latency                    328 cycles
top_dr12_prio_latency_port3            dr12_prio_latency_port3              32 cycles
top_prio_latency_notice_storm          prio_latency_notice_storm            32 cycles
top_rate_accuracy                      rate_10m                             0.5%
top_rate_accuracy                      rate_1g                              0.5%
top_rate_accuracy                      rate_25g                             0.5%
top_wake_turns_group_rate              wake_turns_group_rate                0.5%
top_wake_turns_queue_rate              wake_turns_queue_rate                0.5%
top_dr10_committed_split               dr10_committed_share_error           2%
top_peak_bound                         peak_bound                           9,216 bytes
top_fairness                           fairness_64                          2%
top_dr11_small_quantum_fairness        fairness_mixed                       2%
top_group_fairness_q1500               group_fairness_q1500                 2%
top_group_fairness_q256                group_fairness_q256                  2%
top_group_fairness_windows_q256        group_fairness_windows_q256          2%
top_group_fairness_windows_q1500       group_fairness_windows_q1500         2%
top_group_fairness_windows_jumbo_q256  group_fairness_windows_jumbo_q256    2%
top_group_fairness_parking             group_fairness_parking               2%
top_park_group_rate_w1_w2              park_group_rate                      0.5%
top_park_group_rate_w2_w3              park_group_rate                      0.5%
top_park_group_rate_w1_w1              park_group_rate                      0.5%
top_park_group_rate_w2_w2              park_group_rate                      0.5%
top_park_group_share                   park_group_share                     2%
top_park_group_share_2subs             park_group_share                     2%
top_park_group_share_3subs             park_group_share                     2%
top_park_sub_share                     park_sub_share                       2%
top_park_sub_burst_sibling             park_sub_burst_sibling               0.5%
top_dr03_list_edit_load                parking_rate_error                   0.5%
top_dr09_wheel_parking_load            parking_rate_error_committed         0.5%
top_dr09_parking_long_window           parking_rate_error_committed         0.5%
top_storm_parked_wake                  storm_parked_wake_rate_error         0.5%
top_storm_parked_wake_s256_q4          storm_parked_wake_rate_error         0.5%
top_small_burst_limited_group          small_burst_group_rate_60g           0.5%
top_small_burst_limited_group          small_burst_group_rate_80g           0.5%
top_shadow_full_traffic                shadow_slot_use                      0.999
top_shadow_full_traffic_committed      shadow_slot_use_committed            0.999
top_commit_lists_slot_use              commit_lists_slot_use                0.999
top_shadow_full_traffic_group          shadow_slot_use_group                0.999
top_shadow_group_slot_loss             shadow_slot_use_group                0.999
top_shadow_small_group_burst           small_group_burst_slot_use           0.999
top_shadow_weights                     shadow_share_after                   2%
top_shadow_full_traffic                shadow_commit_cycles                 400 cycles
top_shadow_rate_change                 shadow_rate_1g                       0.5%
top_shadow_rate_change                 shadow_rate_10m                      0.5%
top_committed_starve_4subs             committed_starve_4subs               10%
top_committed_starve_7subs             committed_starve_7subs               10%
top_committed_starve_groups            committed_starve_groups              10%
top_committed_raise_direct             committed_raise_direct               2%
top_committed_raise_shadow             committed_raise_shadow               2%
top_peak_lower_direct                  peak_lower_direct                    0 bytes
top_peak_lower_shadow                  peak_lower_shadow                    0 bytes
top_peak_clamp_group_direct            peak_clamp_group_direct              0 bytes
top_peak_clamp_group_shadow            peak_clamp_group_shadow              0 bytes
top_peak_clamp_sub_shadow              peak_clamp_sub_shadow                0 bytes
top_peak_clamp_queue_direct            peak_clamp_queue_direct              0 bytes
top_peak_clamp_burst_lower             peak_clamp_burst_lower               0 bytes
"""


def figure(text, name):
    if name == "shadow_commit_cycles":
        found = COMMIT_RE.findall(text)
        if len(found) != 1:
            return None
        mean, longest = found[0]
        return f"{mean}, {longest} cycles", "MET" if int(longest) <= COMMIT_LIMIT else "MISSED"
    found = [f for f in FIGURE_RE.findall(text) if f[0] == name]
    if len(found) != 1:
        return None
    _, value, unit, _, verdict = found[0]
    return f"{value} {unit}", verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", default="build/test", help="log folder of one make test run")
    opts = parser.parse_args()

    failures = []
    print(f"{'Test':35s}{'Figure':38s}{'Measured':26s}{'Required':14s}State")
    for line in ROWS.strip().splitlines():
        test, name, required = line.split(None, 2)
        log = os.path.join(opts.logs, test + ".log")
        if not os.path.exists(log):
            failures.append(f"{test}: no log {log}")
            continue
        with open(log, errors="replace") as handle:
            result = figure(handle.read(), name)
        if result is None:
            failures.append(f"{test}: figure {name} missing or not parsed")
            continue
        print(f"{test:35s}{name:38s}{result[0]:26s}{required:14s}{result[1]}")

    for line in failures:
        print("FIGURES-FAIL " + line)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
