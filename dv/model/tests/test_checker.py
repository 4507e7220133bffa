import json
import pathlib
import subprocess
import sys

import loopback

CHECK = loopback.MODEL / "check_top.py"


def check(run, *options):
    (run / "report.json").unlink(missing_ok=True)
    done = subprocess.run([sys.executable, str(CHECK), str(run), *options], capture_output=True, text=True)
    report = json.loads((run / "report.json").read_text())
    return done.returncode, report


def main():
    run, cfg = loopback.make_run(pathlib.Path(sys.argv[1]),
                                 ["frames 1", "mods 64qam", "seed 9", "tx_epoch 2000"],
                                 snr_db=22, taps=((0.0, 1.0), (30.0, 0.4)))
    failed = []
    clean = loopback.reference(run, cfg)
    for corrupt, should_pass, field in ((None, True, None), ("sign", False, "llr"),
                                        ("beats", False, "framing"), ("evm", False, "evm")):
        loopback.write_dut(run, cfg, corrupt, clean)
        code, report = check(run)
        caught = any(f.startswith(field) for f in report["failures"]) if field else True
        ok = (code == 0) == should_pass and caught
        print(f"{corrupt or 'clean'}: exit {code}, failures {report['failures']}")
        if not ok:
            failed.append(corrupt or "clean")

    # the closed-loop model holds still on a channel that the ephemeris predicts exactly
    still, still_cfg = loopback.make_run(pathlib.Path(sys.argv[1]) / "closed",
                                         ["frames 1", "mods 16qam", "seed 4", "tx_epoch 2000"], snr_db=22)
    loopback.write_dut(still, still_cfg)
    code, report = check(still, "--sync", "loops")
    print(f"closed loop: exit {code}, failures {report['failures']}")
    if code != 0:
        failed.append("closed loop")

    # a target check without its input fails
    code, report = check(run, "--checks", "cfo")
    print(f"cfo without loop.txt: exit {code}, failures {report['failures']}")
    if code == 0 or not report["failures"][0].startswith("cfo"):
        failed.append("cfo without input")
    if failed:
        sys.exit(f"checker self-test failed: {failed}")


if __name__ == "__main__":
    main()
