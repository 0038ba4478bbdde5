#!/usr/bin/env python3
"""Run make test targets in parallel and print one result line per target."""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time


# CPU seconds of the targets, which only set the start order within each group of main(); a target left out
# counts as short. The unit targets' figures are from a coverage run and include their own builds. The
# top-level, end-to-end and switching targets' figures are from runs of their binaries without coverage and
# without the shared build, which is enough, because they are only compared among themselves.
COST = {
    "test-dfft": 255, "test-angle": 125, "test-dfft-reduced": 120, "test-top-ecc_dfft_delay_long": 110,
    "test-top-commit": 80, "test-cfar-fifo_fail": 80, "test-prim": 75, "test-rfft": 70,
    "test-model-ddm_headroom": 65, "test-top-ecc_fifo_queue": 60, "test-e2e-mimo_tdm12_fast": 55,
    "test-top-ecc_fifo_marker": 55, "test-top-safety_dfft_dly": 50, "test-cfar-modes_reduced": 50,
    "test-top-fifo_queue": 45, "test-rfft-reduced": 45, "test-switch-short": 40, "test-angle-reduced": 40,
    "test-e2e-accuracy_mimo": 40, "test-cfar-fifo_frame": 40, "test-top-sizes": 40, "test-axi": 40,
    "test-top-ecc_angle": 35, "test-top-ecc_multi": 35, "test-top-ecc_same_cycle": 35, "test-top-ecc_fifo_frame": 35,
    "test-top-fullrate": 35, "test-top-close_refused": 35, "test-top-ecc_fifo_detection": 35, "test-seq": 35,
    "test-e2e-mimo_tdm8_padded": 35, "test-e2e-ring_full": 35, "test-seq-reduced": 35, "test-top-ring_poison": 30,
    "test-e2e-accuracy_detect": 30, "test-top-abort_process": 30, "test-top-ecc_dfft_delay": 30,
    "test-top-inflight_timing": 30, "test-top-timing_rule": 30, "test-top-framing": 30,
    "test-top-ecc_dfft_delay_stage2": 30, "test-top-inflight_worst": 30, "test-top-commit_frame_passed": 30,
    "test-top-safety_rwin_dly": 30, "test-top-ecc_dfft_delay_mid": 25, "test-top-close_stray_beat": 25,
    "test-e2e-mimo_ddm_to_tdm": 25, "test-top-ecc_angle_acc": 25, "test-top-errpair": 25,
    "test-top-core_reset_short": 25,
    "test-top-safety_abort_reason": 25, "test-top-ecc_cfar_fold": 25, "test-top-ring_tail_check": 25,
    "test-e2e-axi_error": 25, "test-top-errpair_sources": 20, "test-top-ecc_cfar_band_double": 20,
    "test-e2e-ring_overlap": 20, "test-top-ecc_cfar": 20, "test-e2e-mimo_ddm_arm_limit": 20,
    "test-top-abort_watchdog": 20, "test-top-ecc_cfar_band": 20, "test-top-late_close_gather": 20,
    "test-e2e-mimo_ddm12_k16": 20, "test-top-reset_edges": 20, "test-top-late_close_ring": 20,
    "test-top-late_close_doppler": 20, "test-top-capture_512": 20, "test-top-resets": 20, "test-top-watchdog": 20,
    "test-top-abort_capture": 20, "test-top-inflight": 20, "test-e2e-mimo_tdm4_padded": 20,
    "test-top-ecc_absent": 20, "test-top-ecc_front": 15, "test-top-abort_doppler": 15, "test-top-abort_overrun": 15,
    "test-e2e-ring_sizes": 15, "test-e2e-steer_crc": 15, "test-top-watermark": 15, "test-top-ecc_front_buffers": 15,
    "test-top-ecc_doppler": 15, "test-top-safety_overrun_stall": 15, "test-top-spec_table_cal_slots": 15,
    "test-top-ecc_table_windows": 15, "test-top-ecc_shadow": 15, "test-top-ecc_table_cal": 15,
    "test-top-ecc_doppler_buffers": 15, "test-top-spec_table_iq_slots": 15, "test-top-ecc_table_iq": 15,
    "test-e2e-ring_lastbins": 15, "test-top-safety_acc": 15, "test-top-abort_pair": 15, "test-top-safety_vec": 10,
    "test-top-capture_dec4": 10, "test-top-safety_steer_reo": 10, "test-e2e-mimo_ddm4_k8": 10,
    "test-top-meet_axi_frame_errors": 10, "test-top-safety_band": 10, "test-top-abort_reason_late": 10,
    "test-top-late_axi_error": 10, "test-top-regs_locks": 10, "test-top-ecc_wbuf_record": 10,
    "test-top-ring_same_settings": 10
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
