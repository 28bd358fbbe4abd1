"""The soft post-check on logs written here from the model's packets, and
on copies with one deliberate fault each."""

import importlib.util
import os

import numpy as np

from pudmodel import session, soft, vectors

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def _soft_check():
    spec = importlib.util.spec_from_file_location("soft_check", os.path.join(ROOT, "dv", "tb", "soft_check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def _run(folder, fault=None, **options):
    run = session.build(session.Settings(soft=True, seed=3, **options))
    vectors.write_all(str(folder), run)
    beats, _ = soft.beats_and_masks(run)
    lines = ["reset 1"]
    for n, (user, last, _, data) in enumerate(beats):
        if fault == "sign" and n == 0:
            data ^= 0x80
        if fault == "cb" and last and n == len(beats) - 1:
            user ^= 1 << soft.USER_CB
        lines.append(f"soft {100 + n} {user:07x} {last} {data:064x}")
    lines.append(f"end {200 + len(beats)}")
    (folder / "soft.log").write_text("\n".join(lines) + "\n")
    return run


def test_clean_run_passes(tmp_path):
    _run(tmp_path, bg=2, zc=52, snr=2.0, es_crc=False, jobs=2, combine_seq=[0])
    assert _soft_check().main(["--vec", str(tmp_path), "--log", str(tmp_path / "soft.log")]) == 0


def test_flipped_sign_fails(tmp_path):
    # Value 0 of the first block is a systematic bit of a syndrome stop at
    # high SNR, far from 0, so its sign flips against the code word
    _run(tmp_path, bg=2, zc=52, snr=8.0, es_crc=False, fault="sign")
    assert _soft_check().main(["--vec", str(tmp_path), "--log", str(tmp_path / "soft.log")]) == 1


def test_wrong_block_index_fails(tmp_path):
    _run(tmp_path, bg=1, zc=384, snr=3.0, cbs=2, es_crc=False, fault="cb")
    assert _soft_check().main(["--vec", str(tmp_path), "--log", str(tmp_path / "soft.log")]) == 1


def test_missing_syndrome_stops_fail(tmp_path):
    _run(tmp_path, bg=2, zc=52, snr=8.0, es_syn=False)
    assert _soft_check().main(["--vec", str(tmp_path), "--log", str(tmp_path / "soft.log")]) == 1


def test_listed_position_is_exempt(tmp_path):
    # The same flip passes when the model lists the position as changed
    # after the syndrome window
    import json
    _run(tmp_path, bg=2, zc=52, snr=8.0, es_crc=False, fault="sign")
    path = tmp_path / "soft.json"
    data = json.loads(path.read_text())
    data["blocks"][0]["changed"] = [0]
    path.write_text(json.dumps(data))
    assert _soft_check().main(["--vec", str(tmp_path), "--log", str(tmp_path / "soft.log")]) == 0
