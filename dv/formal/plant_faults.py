#!/usr/bin/env python3
# ============================================================================
# plant_faults.py : shows that every assertion of the proofs can fail
# ============================================================================
"""Plants one fault per row on a copy of the tree (never on the product),
runs the named simulation test of dv/formal/tests.list in the copy and
checks that the test fails with every assertion named in the row among the
failed ones. Each assertion of the proofs' checkers and of the strengthening
invariants is named by at least one row, so none of them is vacuous in
simulation. Not part of make check: python3 dv/formal/plant_faults.py."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

# ----------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------
# id, file, text replaced, replacement, test, assertions that must fail
FAULTS = [
    # Descriptor store and its free-list checker and invariants
    ("F01", "rtl/etm_dsc.v",
     "        free_wr_ptr_q <= free_wr_ptr_q + 1'b1;",
     "        free_wr_ptr_q <= free_wr_ptr_q + 2'd2;",
     "fv_dsc_inv_sim", ["a_inv_queue"]),
    ("F02", "rtl/etm_dsc.v",
     "      .push_data(free_rd_data),",
     "      .push_data(free_rd_data ^ {{(DESC_W - 1) {1'b0}}, 1'b1}),",
     "fv_dsc_inv_sim", ["a_inv_entries", "a_offered_free"]),
    ("F03", "rtl/etm_dsc.v",
     "  wire               fresh_left = (fresh_q != POOL_SIZE);",
     "  wire               fresh_left = (fresh_q != POOL_SIZE + 1'b1);",
     "fv_dsc_inv_sim", ["a_inv_fresh"]),
    ("F04", "rtl/etm_dsc.v",
     "      free_count_q  <= {COUNT_W{1'b0}};",
     "      free_count_q  <= {{(COUNT_W - 1) {1'b0}}, 1'b1};",
     "fv_dsc_inv_sim", ["a_inv_clearing"]),
    ("F05", "rtl/etm_fifo.v",
     "        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;",
     "        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1 + (DEPTH == 4);",
     "fv_dsc_inv_sim", ["a_inv_prefetch"]),
    ("F06", "rtl/etm_ecc_ram.v",
     "  wire [CODE_W-1:0] ram_wr_code = clearing ? {CODE_W{1'b0}} : put_en ? owner_code : fix_code;",
     "  wire [CODE_W-1:0] ram_wr_code = clearing ? {CODE_W{1'b0}} : put_en ? owner_code ^ "
     "{{(CODE_W - 1) {1'b0}}, wr_data[1]} : fix_code;",
     "fv_dsc_inv_sim", ["a_inv_codes"]),
    ("F07", "dv/formal/etm_fv_dsc.sv",
     "        held_q[release_index] <= 1'b0;",
     "        held_q[release_index] <= (release_index == 0);",
     "fv_dsc_inv_sim", ["a_inv_shadow"]),
    ("F08", "dv/formal/etm_fv_dsc_chk.sv",
     "      owned_total <= owned_total + COUNT_W'(alloc) - COUNT_W'(rel_valid);",
     "      owned_total <= owned_total + COUNT_W'(alloc) - COUNT_W'(rel_valid && rel_desc != 0);",
     "fv_dsc_inv_sim", ["a_inv_count", "a_conserved"]),
    ("F09", "rtl/etm_dsc.v",
     "        fresh_q     <= fresh_q + 1'b1;",
     "        fresh_q     <= fresh_q + {{(COUNT_W - 1) {1'b0}}, fresh_q != 5};",
     "fv_dsc_inv_sim", ["a_inv_owned"]),
    ("F10", "rtl/etm_dsc.v",
     "  wire free_push = deq_rel_valid;",
     "  wire free_push = deq_rel_valid && (rel_desc != 3);",
     "fv_dsc_inv_sim", ["a_conserved", "a_exhausted", "a_offered_when_free"]),
    # Queue table with the store, its order checker and invariants
    ("F11", "rtl/etm_qtb.v",
     "  wire succ_hit = g_valid_q && g_more_q && (g_index_q == x_index);",
     "  wire succ_hit = 1'b0;",
     "fv_qtb_inv_sim", ["a_in_order", "a_out_owned", "a_inv_read"]),
    ("F12", "rtl/etm_qtb.v",
     "  wire [COUNT_W-1:0]     e_depth = (depth_fwd_valid_q && depth_fwd_addr_q == e_index) ?",
     "  wire [COUNT_W-1:0]     e_depth = 1'b0 ?",
     "fv_qtb_inv_sim", ["a_enq_depth", "a_inv_read"]),
    ("F13", "rtl/etm_qtb.v",
     "  wire [COUNT_W-1:0]     x_depth = (depth_fwd_valid_q && depth_fwd_addr_q == x_index) ?",
     "  wire [COUNT_W-1:0]     x_depth = 1'b0 ?",
     "fv_qtb_inv_sim", ["a_deq_depth", "a_inv_depth"]),
    ("F14", "rtl/etm_qtb.v",
     "  assign tail_wr_data       = e_desc_q;",
     "  assign tail_wr_data       = tail_rd_data;",
     "fv_qtb_inv_sim", ["a_inv_chain"]),
    ("F15", "rtl/etm_qtb.v",
     "  wire                 enq_slot = (phase_q == PHASE_ENQ);",
     "  wire                 enq_slot = 1'b1;",
     "fv_qtb_inv_sim", ["a_inv_phase"]),
    ("F16", "rtl/etm_ecc_ram.v",
     "          init_busy_q <= (init_addr_q != LAST);",
     "          init_busy_q <= (init_addr_q != LAST) && (DEPTH != 2);",
     "fv_qtb_inv_sim", ["a_inv_clear_steps"]),
    ("F17", "dv/formal/etm_fv_qtb.sv",
     "  assign adm_enq   = want_enq && dsc_free_valid && qtb_init_done && dsc_init_done && !enq_q;",
     "  assign adm_enq   = want_enq && dsc_free_valid && !enq_q;",
     "fv_qtb_inv_sim", ["a_inv_clear"]),
    ("F18", "rtl/etm_qtb.v",
     "      qtb_sch_len_valid <= e_valid_q && !stop;",
     "      qtb_sch_len_valid <= e_valid_q && !stop && !(e_index == 1 && e_desc_q == 2);",
     "fv_qtb_inv_sim", ["a_inv_count"]),
    ("F19", "dv/formal/etm_fv_qtb_chk.sv",
     "        rank_q[enq_d] <= waiting_q[enq_q] - COUNT_W'(same_out);",
     "        rank_q[enq_d] <= waiting_q[enq_q];",
     "fv_qtb_inv_sim", ["a_inv_rank"]),
    ("F20", "dv/formal/etm_fv_qtb_chk.sv",
     "        track_ahead_q <= waiting_q[enq_q] - COUNT_W'(same_out);",
     "        track_ahead_q <= waiting_q[enq_q];",
     "fv_qtb_inv_sim", ["a_inv_track", "a_in_order"]),
    ("F21", "rtl/etm_dsc.v",
     "      .push_data(free_rd_data),",
     "      .push_data(free_rd_data ^ {{(DESC_W - 1) {1'b0}}, 1'b1}),",
     "fv_qtb_inv_sim", ["a_inv_free"]),
    ("F22", "rtl/etm_dsc.v",
     "        free_desc_q <= fresh_q[DESC_W-1:0];",
     "        free_desc_q <= {1'b1, fresh_q[DESC_W-2:0]};",
     "fv_qtb_inv_sim", ["a_inv_names"]),
    ("F23", "rtl/etm_qtb.v",
     "    f_more_q           <= x_more;",
     "    f_more_q           <= 1'b1;",
     "fv_qtb_inv_sim", ["a_inv_stage"]),
    ("F24", "rtl/etm_ecc_ram.v",
     "  wire [CODE_W-1:0] ram_wr_code = clearing ? {CODE_W{1'b0}} : put_en ? owner_code : fix_code;",
     "  wire [CODE_W-1:0] ram_wr_code = clearing ? {CODE_W{1'b0}} : put_en ? owner_code ^ "
     "{{(CODE_W - 1) {1'b0}}, wr_data[1]} : fix_code;",
     "fv_qtb_inv_sim", ["a_inv_codes"]),
    # Timing wheel and its conservation checker
    ("F25", "rtl/etm_whl_lane_write.v",
     "        OP_RESULT: begin\n          entry_wr_en = pending;",
     "        OP_RESULT: begin\n          entry_wr_en = 1'b0;",
     "fv_whl_sim", ["a_pending_matches"]),
    ("F26", "rtl/etm_whl_chain.v",
     "                            exec_drain ? next_node : drain_head_q;",
     "                            exec_drain ? next_node + 1'b1 : drain_head_q;",
     "fv_whl_sim", ["a_drain_listed"]),
    ("F27", "rtl/etm_whl_lane.v",
     "  wire do_append = (exec_plain && !pending) ||",
     "  wire do_append = (exec_plain) ||",
     "fv_whl_sim", ["a_append_once"]),
    ("F28", "rtl/etm_whl_chain.v",
     "      due_q <= !due_margin[SLOT_W-1];",
     "      due_q <= 1'b1;",
     "fv_whl_sim", ["a_never_early"]),
    ("F29", "rtl/etm_whl_lane_issue.v",
     "      issue_list = {1'b0, issue_slot[FINE_W-1:0]};",
     "      issue_list = {1'b0, issue_slot[FINE_W-1:0] - FINE_W'(issue_ahead == 0)};",
     "fv_whl_sim", ["a_not_passed"]),
    # The unlink flag raised in the retime's first operation as well, which
    # only the checker sees
    ("F30", "rtl/etm_whl_lane.v",
     "  wire              do_unlink    = reinsert && in_list;",
     "  wire              do_unlink    = (reinsert || exec_retiming) && in_list;",
     "fv_whl_sim", ["a_unlink_listed"]),
    ("F31", "rtl/etm_whl_lane_issue.v",
     "        issue_slot = move_head_q[NODE_W+:SLOT_W];",
     "        issue_slot = move_head_q[NODE_W+:SLOT_W] + 1'b1;",
     "fv_whl_sim", ["a_move_keeps_time"]),
    ("F32", "rtl/etm_whl.v",
     "    eval_node_q <= lane_eval_next_node[eval_pick_next];",
     "    eval_node_q <= lane_eval_next_node[eval_pick_next] ^ 1'b1;",
     "fv_whl_sim", ["a_result_expected"]),
    # Wheel invariants, at the proof's node count
    ("F33", "rtl/etm_whl_lane_write.v",
     "          entry_wr_data[LISTED_BIT] = 1'b0;",
     "          entry_wr_data[LISTED_BIT] = 1'b1;",
     "fv_whl_inv_sim", ["a_inv_entry"]),
    ("F34", "rtl/etm_whl_lane_write.v",
     "    prev_wr_data  = {tail_valid, tail_node};",
     "    prev_wr_data  = {1'b0, tail_node};",
     "fv_whl_inv_sim", ["a_inv_lists"]),
    ("F35", "rtl/etm_whl_tables.v",
     "  assign entry_word = entry_hit_q ? entry_written_q : entry_rd_data;",
     "  assign entry_word = entry_rd_data;",
     "fv_whl_inv_sim", ["a_inv_read"]),
    ("F36", "rtl/etm_whl_lane_issue.v",
     "        issue_last = (drain_now_head == drain_now_tail);",
     "        issue_last = (drain_now_head == drain_now_tail) && (drain_now_head != 0);",
     "fv_whl_inv_sim", ["a_inv_stage"]),
    ("F37", "rtl/etm_whl_lane_issue.v",
     "{{(OUT_W - 1) {1'b0}}, (exec_op == OP_RESULT)};",
     "{{(OUT_W - 1) {1'b0}}, (exec_op == OP_RESULT && exec_node != 0)};",
     "fv_whl_inv_sim", ["a_inv_eval"]),
    ("F38", "rtl/etm_whl_lane_write.v",
     "      tail_wr_data  = {TAIL_W{1'b0}};",
     "      tail_wr_data  = {2'b00, {NODE_W{1'b1}}};",
     "fv_whl_inv_sim", ["a_inv_sweep"]),
    ("F39", "rtl/etm_whl.v",
     "  wire eval_hold = eval_valid && !eval_ready;",
     "  wire eval_hold = !eval_ready;",
     "fv_whl_inv_sim", ["a_inv_harness"]),
]

COPY = ["rtl", "dv", "tools", "Makefile"]
LABEL_RE = re.compile(r"\b(a_\w+): ")


def plant(row, out):
    ident, path, old, new, test, expect = row
    tree = os.path.join(out, ident)
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for name in COPY:
        source = os.path.abspath(name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, name))
        else:
            shutil.copy(source, tree)
    target = os.path.join(tree, path)
    with open(target) as handle:
        text = handle.read()
    if text.count(old) != 1:
        return row, "BAD-ROW", set(), f"text found {text.count(old)} times in {path}"
    with open(target, "w") as handle:
        handle.write(text.replace(old, new))
    # The simulator comes from the make variables of tools/tools.mk
    proc = subprocess.run(["make", "test", "TEST_LISTS=dv/formal/tests.list",
                           f"ONLY=^{test}$", "JOBS=1"],
                          cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True)
    log_path = os.path.join(tree, "build", "test", test + ".log")
    log = open(log_path).read() if os.path.exists(log_path) else ""
    fired = set(LABEL_RE.findall(log))
    failed = "FAIL" in proc.stdout and "TEST PASSED" not in log
    if not failed:
        return row, "SURVIVED", fired, ""
    missing = [name for name in expect if name not in fired]
    if missing:
        return row, "MISSED", fired, "not failed: " + " ".join(missing)
    return row, "CAUGHT", fired, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/fv/faults")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="")
    opts = parser.parse_args()
    os.makedirs(opts.out, exist_ok=True)
    rows = [r for r in FAULTS if re.search(opts.only, r[0])]
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        for row, state, fired, note in pool.map(lambda r: plant(r, opts.out), rows):
            bad += state != "CAUGHT"
            print(f"{state:8s} {row[0]} {row[4]:15s} expected {' '.join(row[5])}"
                  f"  fired {' '.join(sorted(fired))} {note}", flush=True)
    print(f"faults: {len(rows) - bad} caught, {bad} not")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
