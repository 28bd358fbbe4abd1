#!/usr/bin/env python3
"""Run model/pusch.py once per set of options and sources, and copy its vectors to --out."""
import fcntl
import hashlib
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MODEL = ROOT / "model" / "pusch.py"


def split_out(argv):
    if "--out" not in argv[:-1]:
        raise SystemExit("model_cache.py: --out DIR is required")
    index = argv.index("--out")
    return argv[:index] + argv[index + 2:], Path(argv[index + 1])


def key(options):
    digest = hashlib.sha256("\0".join(options).encode())
    for path in sorted((ROOT / "model").rglob("*")):
        if path.is_file() and "__pycache__" not in path.parts and path.parts[-2] != "tests":
            digest.update(str(path.relative_to(ROOT)).encode())
            digest.update(path.read_bytes())
    return digest.hexdigest()[:24]


def main():
    if len(sys.argv) < 3 or sys.argv[1] != "--cache":
        raise SystemExit("usage: model_cache.py --cache DIR MODEL_OPTIONS... --out DIR")
    cache = Path(sys.argv[2])
    options, out = split_out(sys.argv[3:])
    cache.mkdir(parents=True, exist_ok=True)
    entry = cache / key(options)
    log = entry.with_suffix(".log")

    # The builds run side by side, so the second caller waits for the first
    # one's vectors instead of writing them again
    with open(entry.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not entry.is_dir():
            work = entry.with_suffix(".tmp")
            shutil.rmtree(work, ignore_errors=True)
            result = subprocess.run([sys.executable, str(MODEL), *options, "--out", str(work)],
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            # The log names the folder that the caller asked for
            text = result.stdout.replace(str(work), "{out}")
            sys.stdout.write(text.replace("{out}", str(out)))
            if result.returncode != 0:
                return result.returncode
            log.write_text(text)
            work.rename(entry)
        else:
            sys.stdout.write(log.read_text().replace("{out}", str(out)))

    if out.exists():
        shutil.rmtree(out)
    shutil.copytree(entry, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
