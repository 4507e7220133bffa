import json
import pathlib
import shutil
import subprocess
import sys

import loopback

from cupref import config  # noqa: E402
from cupref import waveform as wf  # noqa: E402

CHECK = loopback.MODEL / "check_top.py"
P = wf.FRAME_LEN
LATENCY = 8600  # window end to the selector in the synthetic block
PIPE = 3226  # selector to the first beat

# Chain 0 receives satellite A with frame f committed at 82,000.25 + f P, chain 1 satellite B at
# 382,000.25 + g P. The HANDOVER to chain 1 lands at T_h = 200,000.5, so the first slot at or after it
# is cycle 200,001. Frame 0 of A passes whole. Frame 0 of B (C >= T_h) reaches the selector at about
# 400,000 while A's frame 0 is in flight until about 683,800: it is refused and counted, and B's
# frame 1 passes. Chain 1 is in SYNC at T_h, so HANDOVER_NOT_READY carries SYNC, and it enters TRACK
# at 374,000, while symbol 60 of A waits in the LLR output.
T_H = 200000 * 65536 + 32768
TRACK_1 = 374000
CASE = ["frames 1", "satb_frames 2", "mods qpsk", "seed 5", "tx_epoch 2000", "chains 2", "satb_mods 16qam",
        "satb_zc_root 7", "satb_tx_epoch 2000", "expect_overlap on"]


def check(run, *options):
    (run / "report.json").unlink(missing_ok=True)
    done = subprocess.run([sys.executable, str(CHECK), str(run), *options], capture_output=True, text=True)
    if not (run / "report.json").exists():
        print(done.stdout[-2000:], done.stderr[-4000:])
        return done.returncode, dict(failures=["no report"])
    return done.returncode, json.loads((run / "report.json").read_text())


def references(run, cfg):
    import check_top  # noqa: E402

    out = {}
    for c in (0, 1):
        ctx = check_top.chain_context(run, cfg, c, "ephem", "ideal")
        out[c] = {(r.frame, r.symbol): r for r in ctx["results"]}
    return out


def start_of(r):
    return int(round(r.window_start + wf.FFT_N + LATENCY + PIPE))


def write_block(run, refs, corrupt=None):
    """The records that a block following the specification gives for this case, with one fault."""
    deliver = [(0, 0), (1, 1)] + ([(1, 0)] if corrupt == "refused_delivered" else [])
    packets, traced = [], []
    for c, f in deliver:
        for s in range(1, wf.SYMS_PER_FRAME):
            r = refs[c][(f, s)]
            if corrupt in ("h3", "dropped") and (c, f, s) == (0, 0, 60):
                continue
            drop = int((corrupt == "drop_flag" and (c, f, s) == (0, 0, 10)) or
                       (corrupt == "dropped" and (c, f, s) == (0, 0, 61)))
            packets.append((start_of(r), c, r, drop))
            traced.append((start_of(r) - PIPE, c, r))
    loopback.write_packets(run / "llr.txt", packets)
    loopback.write_obs(run / "obs.txt", traced)

    refused_at = int(refs[1][(0, 1)].window_start + wf.FFT_N + LATENCY)
    applied = 200001 + (1 if corrupt == "late_handover" else 0)
    events = [(1000, 0x01, 2, 0), (1000, 0x01, 2, 1), (92000, 0x01, 3, 0), (TRACK_1, 0x01, 3, 1),
              (applied, 0x09, 0, 1)]
    if corrupt != "ready":
        events.append((applied, 0x14, 2, 1))
    if corrupt != "no_refused_event":
        events.append((refused_at, 0x13, 0, 1))
    if corrupt == "dropped":
        events.append((start_of(refs[0][(0, 60)]) - PIPE, 0x10, 60, 0))
    with open(run / "evq.txt", "w") as f:
        for cycle, code, data, chain in sorted(events):
            f.write(f"{cycle + 100} {code} {cycle << 16} {data} {chain}\n")

    (run / "sw.txt").write_text(f"arm 150000 0 handover {T_H} {50000.5} 0 0 0 0 0 apply 0 1\n")
    refused = 0 if corrupt == "counter" else 1
    (run / "sel.txt").write_text(
        "SEL_CUT_COUNT 0 0\nSEL_REFUSED_COUNT 0 0\nSEL_PASSED_COUNT 0 1\n"
        f"SEL_CUT_COUNT 1 0\nSEL_REFUSED_COUNT 1 {refused}\nSEL_PASSED_COUNT 1 1\n"
        f"SEL_STATUS - 1\nSEL_HANDOVER_T - {T_H}\nSEL_HANDOVER_COUNT - 1\n")


def main():
    base = pathlib.Path(sys.argv[1])
    run, cfg = loopback.make_run(base / "clean", CASE, delay=80000.25, snr_db=25, delay_b=380000.25)
    refs = references(run, config.with_defaults(config.read(run / "case.cfg")))
    failed = []

    # the clean run passes every check, chain 1's window included
    write_block(run, refs)
    code, report = check(run, "--checks", "framing,llr,evm,window,window_1,select,stream,handover")
    print(f"clean: exit {code}, failures {report['failures']}")
    print("  selector latency", report.get("selector_model", {}).get("latency"),
          "target", json.dumps(report.get("select", {}).get("target")))
    if code != 0:
        failed.append("clean")

    # the switch check's view of a chain that does not serve: by C against T_h, and TRACK at symbol 1
    import check_select
    import check_top
    views = {}
    for c, offset in ((0, 82000.25), (1, 382000.25)):
        ctx = dict(chain=c, run=check_top.ChainDir(run, c),
                   meta=dict(_mappers={0: lambda m, offset=offset: m + offset}, pieces=[]))
        view = check_select.serving_view(check_top.ChainDir(run, c), ctx)
        views[c] = [view(0, f) for f in (-1, 0, 1)]
    wanted = {0: [(True, False), (True, True), (False, True)], 1: [(False, False), (True, True), (True, True)]}
    print(f"serving view: {views}")
    if views != wanted:
        failed.append("serving view")

    # a symbol dropped whole by the LLR output, with LLR_DROP and the flag on the next one, is no fault
    folder = base / "dropped"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(run, folder)
    write_block(folder, refs, "dropped")
    code, report = check(folder, "--checks", "select,stream,handover")
    print(f"dropped: exit {code}, failures {report['failures']}, stream {report.get('stream')}")
    if code != 0:
        failed.append("dropped")

    # each fault is caught by its check
    selection = "select,stream,handover"
    faults = (("refused_delivered", ("select", "stream")), ("no_refused_event", ("select",)), ("counter", ("select",)),
              ("ready", ("select",)), ("late_handover", ("handover",)), ("h3", ("stream",)), ("drop_flag", ("stream",)))
    for corrupt, caught in faults:
        folder = base / corrupt
        shutil.rmtree(folder, ignore_errors=True)
        shutil.copytree(run, folder)
        write_block(folder, refs, corrupt)
        code, report = check(folder, "--checks", selection)
        kinds = {f.split(":")[0] for f in report["failures"]}
        print(f"{corrupt}: exit {code}, failures {report['failures']}")
        if code == 0 or not set(caught) <= kinds:
            failed.append(corrupt)

    # the same run does not meet a case that claims no overlap
    folder = base / "no_overlap_claim"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(run, folder)
    cfg_lines = (folder / "case.cfg").read_text().replace("expect_overlap on", "expect_overlap off")
    (folder / "case.cfg").write_text(cfg_lines)
    code, report = check(folder, "--checks", "select")
    print(f"expect_overlap off: exit {code}, failures {report['failures']}")
    if code == 0:
        failed.append("expect_overlap off")

    # a release-1.0 target check on chain 1 reads chain 1's records: 300 polls in TRACK, locked, 50 Hz off
    folder = base / "clean"
    polls = "".join(f"{100000 + 4608 * n} 3 1 0 0 {(100000 + 4608 * n) << 16} 0 0 50.0 0.0 1 0\n" for n in range(300))
    (folder / "loop_1.txt").write_text(polls)
    code, report = check(folder, "--checks", "cfo_1")
    print(f"cfo_1 on loop_1.txt: exit {code}, failures {report['failures']}, figures {report.get('cfo_1')}")
    if code != 0 or abs(report["cfo_1"]["rms_hz"] - 50.0) > 1e-6:
        failed.append("cfo_1")
    code, report = check(folder, "--checks", "cfo")
    print(f"cfo without loop.txt: exit {code}, failures {report['failures']}")
    if code == 0:
        failed.append("cfo without loop.txt")
    (folder / "loop_1.txt").unlink()

    # without the selector's records the checks fail
    folder = base / "no_records"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(run, folder)
    (folder / "sel.txt").unlink()
    (folder / "evq.txt").unlink()
    code, report = check(folder, "--checks", selection)
    print(f"no sel.txt and evq.txt: exit {code}, failures {report['failures']}")
    if code == 0 or len(report["failures"]) < 3:
        failed.append("no records")
    if failed:
        sys.exit(f"two-chain checker self-test failed: {failed}")


if __name__ == "__main__":
    main()
