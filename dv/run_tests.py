#!/usr/bin/env python3
"""Run make test targets in parallel and print one result line per target."""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time


# CPU seconds of the targets that take 25 or more in a coverage run, their own build included, which only set
# the start order; a target left out counts as short
COST = {
    "test-top-commit": 415, "test-dfft": 235, "test-top-ecc_dfft_delay_long": 135, "test-angle": 130,
    "test-dfft-reduced": 120, "test-e2e-mimo_tdm12_fast": 95, "test-top-close_refused": 75, "test-top-fifo_queue": 75,
    "test-top-ecc_fifo_queue": 75, "test-top-ecc_fifo_marker": 75, "test-top-safety_dfft_dly": 70, "test-rfft": 65,
    "test-prim": 65, "test-switch-short": 60, "test-e2e-accuracy_mimo": 55, "test-top-sizes": 55,
    "test-angle-reduced": 55, "test-cfar-modes_reduced": 50, "test-cfar-fifo_fail": 50,
    "test-e2e-mimo_tdm8_padded": 50, "test-top-fullrate": 50, "test-top-ecc_same_cycle": 50,
    "test-top-commit_frame_passed": 50, "test-top-ecc_fifo_detection": 50, "test-e2e-ring_full": 45,
    "test-top-ecc_angle": 45, "test-top-ecc_fifo_frame": 45, "test-cfar-fifo_frame": 45, "test-top-abort_process": 45,
    "test-top-inflight_worst": 40, "test-top-inflight_timing": 40, "test-rfft-reduced": 40, "test-top-ecc_multi": 40,
    "test-seq-reduced": 40, "test-top-errpair": 40, "test-axi": 40, "test-seq": 40,
    "test-top-ecc_dfft_delay_stage2": 40, "test-e2e-accuracy_detect": 40, "test-top-timing_rule": 35,
    "test-top-safety_acc": 35, "test-top-framing": 35, "test-top-safety_abort_reason": 35,
    "test-top-safety_rwin_dly": 35, "test-top-ecc_dfft_delay": 35, "test-top-ready_powerup": 35,
    "test-top-ecc_dfft_delay_mid": 35, "test-e2e-mimo_ddm_to_tdm": 35, "test-top-close_stray_beat": 35,
    "test-top-late_close_ring": 35, "test-top-abort_doppler": 30, "test-top-late_close_doppler": 30,
    "test-top-late_close_gather": 30, "test-top-ecc_cfar_band_double": 30, "test-top-ring_tail_check": 30,
    "test-top-ecc_angle_acc": 30, "test-top-ecc_cfar": 30, "test-e2e-mimo_ddm_arm_limit": 30,
    "test-top-ecc_cfar_band": 30, "test-top-spec_table_iq_slots": 30, "test-top-spec_table_cal_slots": 30,
    "test-top-errpair_sources": 30, "test-top-safety_vec": 30, "test-e2e-mimo_ddm12_k16": 30,
    "test-e2e-axi_error": 30, "test-top-safety_band": 30, "test-e2e-ring_overlap": 30, "test-top-reset_edges": 30,
    "test-top-abort_watchdog": 25, "test-top-ecc_cfar_fold": 25, "test-top-capture_512": 25, "test-top-watchdog": 25,
    "test-top-safety_overrun_stall": 25, "test-dfe": 25
}


def load_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as fh:
        for line in fh:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            target, _, reason = line.partition(" ")
            known[target] = reason.strip()
    return known


def run(target, build, jobs, coverage):
    log = os.path.join(build, "logs", target + ".log")
    command = ["make", "--no-print-directory", target, "JOBS=%d" % jobs]
    env = dict(os.environ)
    if coverage:
        command.append("COVERAGE=1")
        env["PRS_COVERAGE_PREFIX"] = os.path.join(coverage, target)
    start = time.time()
    with open(log, "w") as fh:
        child = subprocess.Popen(command, stdout=fh, stderr=subprocess.STDOUT, env=env)
        # wait4 gives the user and system time of make and of every process below it that was waited for
        _, status, usage = os.wait4(child.pid, 0)
        child.returncode = os.waitstatus_to_exitcode(status)
    return target, child.returncode, time.time() - start, usage.ru_utime + usage.ru_stime, log


def tail(path, lines=25):
    with open(path, errors="replace") as fh:
        return "".join(fh.readlines()[-lines:])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="*")
    parser.add_argument("--build", default="build")
    # simulations run on one thread each, so every core takes a test
    # the cores this process may run on, which a CPU affinity mask can limit
    cores = len(os.sched_getaffinity(0))
    parser.add_argument("--parallel", type=int, default=max(2, cores))
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    # make jobs of each target's build, half the cores unless given
    parser.add_argument("--jobs", type=int, default=max(1, cores // 2))
    # folder for the coverage data of each simulation and the list of targets that ran
    parser.add_argument("--coverage")
    # file created once the last target has started and a slot is free, so that a caller can start its next
    # stage on the idle core; it is also created when the run ends
    parser.add_argument("--tail-file")
    args = parser.parse_args()

    if not args.targets:
        print("test: no test target defined")
        return 1
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    known = load_known(args.known)
    jobs = args.jobs
    coverage = os.path.abspath(args.coverage) if args.coverage else None
    if coverage:
        os.makedirs(coverage, exist_ok=True)
        for stale in glob.glob(os.path.join(coverage, "*")):
            os.remove(stale)
        ran = open(os.path.join(coverage, "targets.txt"), "w")

    # the longest target on the shared top-level model first, so that the model build starts at once, then the
    # unit and model targets while it builds, then the other top-level targets, longest first in each group
    by_cost = sorted(args.targets, key=lambda t: -COST.get(t, 0))
    shared = [t for t in by_cost if t.startswith(("test-top-", "test-e2e-", "test-switch-"))]
    order = shared[:1] + [t for t in by_cost if t not in shared] + shared[1:]

    def mark_tail():
        if args.tail_file and not os.path.exists(args.tail_file):
            open(args.tail_file, "w").close()

    passed = failed = expected = 0
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        futures = [pool.submit(run, t, args.build, jobs, coverage) for t in order]
        for done, fut in enumerate(concurrent.futures.as_completed(futures), 1):
            if len(order) - done < args.parallel:
                mark_tail()
            target, rc, secs, cpu, log = fut.result()
            cpu_total += cpu
            if coverage:
                ran.write("%s %d\n" % (target, rc))
                ran.flush()
            if rc == 0:
                passed += 1
                note = " (listed as a known issue, now passing)" if target in known else ""
                print("PASS %-32s %6.1f s %7.1f cpu-s%s" % (target, secs, cpu, note))
            elif target in known:
                expected += 1
                print("KNOWN-FAIL %-26s %6.1f s %7.1f cpu-s  %s" % (target, secs, cpu, known[target]))
            else:
                failed += 1
                print("FAIL %-32s %6.1f s %7.1f cpu-s  log: %s" % (target, secs, cpu, log))
                sys.stdout.write(tail(log))
            sys.stdout.flush()

    mark_tail()
    print("known issues failing: %d" % expected)
    print("cpu time: %.1f s (%.1f min)" % (cpu_total, cpu_total / 60))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
