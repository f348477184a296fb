#!/usr/bin/env python3
# Equivalence proofs of surviving mutants

import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
COMMON = [f"rtl/common/{name}.sv" for name in (
    "hr_pkg hr_ram_sp hr_ram_1r1w hr_ram_1r1w_mask hr_ram_1r1w_packed hr_fifo_flops hr_fifo_ram "
    "hr_fifo hr_skid hr_round_sat hr_log2 hr_prefix_adder hr_csa_tree hr_mul_csa hr_mul_tree hr_cmul3 hr_twiddle_rom "
    "hr_twiddle_terms_rom hr_fft_twiddle hr_fft_delay hr_fft_transform_count "
    "hr_fft_stage hr_fft_sdf").split()]
DOPPLER = [f"rtl/post/hr_doppler{name}.sv" for name in (
    "_pkg _reader _window _feeder _transform _accumulate _corner_out _writer").split() + [""]]
DOPPLER_PARAMS = "-G DOPPLER_LEN_MAX=256 -G TX_MAX=12 -G CORNER_HALF_BYTES=262144"
ALIGNER = ["rtl/common/hr_pkg.sv", "rtl/common/hr_ram_sp.sv", "rtl/common/hr_round_sat.sv"] + [
    f"rtl/ingest/hr_aligner{name}.sv" for name in (
        "_pkg _port _bank _builder _skew _lane _readout").split() + [""]]
REDUCED = ("-G RANGE_LEN_MAX=256 -G KEPT_BINS_MAX=128 -G DOPPLER_LEN_MAX=64 -G TX_MAX=4 "
           "-G AZIMUTH_LEN_MAX=64 -G MAP_CELLS_MAX=8192 -G LIST_RECORDS_MAX=1024")

# Each proof names its top, files, parameters and the submodules cut out of it
# Local files lie beside the proof and are read unchanged into both copies.
# A flat proof flattens the kept submodules and also cuts every flop without a reset, so only
# the reset state and the control it drives are searched, unless it keeps them with cut=False.
PROOFS = {
    "M06": dict(top="hr_doppler_pair", files=[DOPPLER[0], DOPPLER[1], DOPPLER[3]],
                local=["pair.sv"], params="-G DOPPLER_LEN_MAX=64", boxes=[], flat=True),
    "M07": dict(top="hr_frame_seq", files=["rtl/top/hr_frame_seq_check.sv",
                                           "rtl/top/hr_frame_seq.sv"], params=REDUCED, boxes=[]),
    "M20": dict(top="hr_ingress", files=["rtl/common/hr_crc32_128.sv",
                                         "rtl/ingest/hr_ingress_header.sv",
                                         "rtl/ingest/hr_ingress.sv"], params="",
                boxes="hr_fifo hr_crc32_128 hr_ingress_header hr_skid".split()),
    "M25": dict(top="hr_doppler_writer", files=DOPPLER[:1] + ["rtl/post/hr_doppler_writer.sv"],
                params="-G DOPPLER_LEN_MAX=64 -G CORNER_HALF_BYTES=32768", boxes=[], flat=True),
    "M28": dict(top="hr_doppler", files=["rtl/post/hr_write_fence.sv"] + DOPPLER,
                params=DOPPLER_PARAMS,
                boxes="hr_doppler_reader hr_doppler_window hr_doppler_feeder "
                      "hr_doppler_transform hr_doppler_accumulate hr_doppler_corner_out "
                      "hr_doppler_writer hr_write_fence hr_ram_1r1w".split()),
    "M30": dict(top="hr_doppler", files=["rtl/post/hr_write_fence.sv"] + DOPPLER,
                local=["quiet.sv"], params=DOPPLER_PARAMS,
                boxes="hr_doppler_reader hr_doppler_window hr_doppler_feeder "
                      "hr_doppler_transform hr_doppler_accumulate hr_doppler_corner_out "
                      "hr_write_fence hr_ram_1r1w".split(), flat=True),
    "M40": dict(top="hr_raw_lane_rows", files=["rtl/ingest/hr_cube_writer_raw_pkg.sv",
                                               "rtl/ingest/hr_cube_writer_raw_lane.sv"],
                local=["rows.sv"], params="", boxes=["hr_fifo"], flat=True, cut=False),
    "M65": dict(top="hr_cfar_rank", files=["rtl/post/hr_cfar_rank.sv"],
                params="-G COUNT=64 -G WIDTH=1 -G TAG_WIDTH=1", boxes=[]),
    "M73": dict(top="hr_fft_sdf", files=[], params="-G LOG2_MAX=4 -G TAG_WIDTH=2", boxes=[],
                flat=True, free=["context_q"]),
}

# Invariant proofs run the named formal harness on the faulty copy alone by k-induction.
# A passing invariant shows that the faulty line gives the old value in every reachable state.
INVARIANTS = {
    "M36": dict(top="hr_doppler_accumulate_cells",
                files=COMMON + [DOPPLER[0], "rtl/post/hr_doppler_accumulate.sv"],
                local=["cells.sv"], depth=2, defines="-G DOPPLER_LEN_MAX=2", cuts=[]),
    "M75": dict(top="hr_aligner_builder_frames", files=[ALIGNER[0], ALIGNER[3], ALIGNER[6]],
                local=["frames.sv", "open.sv"], depth=2, defines="",
                cuts=[f"w:u_builder.{name}" for name in (
                    "close_drained close_in_time close_settled close_header_in_time").split()]),
}


def miter_script(proof):
    lines = []
    for side in ("gold", "gate"):
        sources = " ".join([f"{side}/{path}" for path in COMMON + proof["files"]] +
                           proof.get("local", []))
        boxes = "".join(f" --blackboxed-module {box}" for box in proof["boxes"])
        lines += [f"# Elaborate the {side} copy",
                  f"read_slang {sources}{boxes} --top {proof['top']} {proof['params']}".rstrip(),
                  f"hierarchy -top {proof['top']}", "proc"]
        if proof.get("flat"):
            lines += ["flatten", "memory_map", "opt_clean"]
        lines.append(f"rename {proof['top']} {side}")
        if proof["boxes"]:
            lines.append(f"expose -evert {side}/c:*")
        if proof.get("flat") and proof.get("cut", True):
            kept = "".join(f" {side}/c:*{name}* %d" for name in proof.get("free", []))
            lines.append(f"expose -evert-dff {side}/t:$dff{kept}")
        for name in proof.get("free", []):
            lines.append(f"setattr -set keep_free 1 {side}/w:*{name}*")
        lines += [f"hierarchy -top {side}", f"design -stash {side}", ""]
    lines += ["# Compare every output, cut ports included, from one common start state",
              "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter",
              "memory_map", "opt_clean"]
    lines.append("setundef -init -zero w:* a:keep_free %d" if proof.get("free") else
                 "setundef -init -zero")
    return "\n".join(lines) + "\n"


SBY = """[options]
mode prove

[engines]
abc scorr; dc2; pdr

[script]
script miter.ys

[files]
miter.ys
gold
gate
"""

def invariant_sby(proof):
    # Take the harness from the tree, three levels above the run folder build/mutants/<id>
    harness = [pathlib.Path(proof["harness"]).name] if "harness" in proof else []
    sources = " ".join([f"gate/{path}" for path in proof["files"]] + harness + proof["local"])
    lines = ["[options]", "mode prove", f"depth {proof['depth']}", "", "[engines]",
             "smtbmc bitwuzla", "", "[script]",
             f"read_slang {proof['defines']} {sources} --top {proof['top']}".replace("  ", " "),
             f"prep -flatten -top {proof['top']}"] + [
                 "cutpoint " + " ".join(proof["cuts"])] * bool(proof["cuts"]) + [
             "opt_clean", "memory_map", "opt -full", "techmap", "opt -fast", "setundef -anyseq",
             "", "[files]", "gate"] + [f"{name} ../../../{proof['harness']}" for name in harness] + \
        proof["local"]
    return "\n".join(lines) + "\n"


# Write the Yosys miter script and the SymbiYosys file of each named row
for ident in sys.argv[1:] or sorted(PROOFS) + sorted(INVARIANTS):
    folder = ROOT / "dv" / "mutants" / "proofs" / ident
    folder.mkdir(parents=True, exist_ok=True)
    header = f"# Generated by scripts/mutant_miter.py {ident}\n"
    if ident in INVARIANTS:
        (folder / f"{ident}.sby").write_text(header + invariant_sby(INVARIANTS[ident]))
    else:
        (folder / "miter.ys").write_text(header + miter_script(PROOFS[ident]))
        local = "".join(f"{name}\n" for name in PROOFS[ident].get("local", []))
        (folder / f"{ident}.sby").write_text(header + SBY + local)
    print(f"mutant_miter: wrote {folder.relative_to(ROOT)}")
