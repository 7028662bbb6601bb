#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "result"]

# Unit test that each RTL file belongs to
UNIT_OF_FILE = [
    (r"bpb_scd", "scd"),
    (r"bpb_list", "list"),
    (r"bpb_ingest|bpb_gold", "ingest"),
    (r"bpb_rrc", "rrc"),
    (r"bpb_mask", "mask"),
    (r"bpb_post", "post"),
    (r"bpb_seq", "seq"),
    (r"bpb_regs", "regs"),
    (r"bpd_scd|bpd_list|bpd_core", "bpd_core"),
    (r"bpd_frozen", "bpd_frozen"),
    (r"bpd_ingest|bpd_ram", "bpd_ingest"),
    (r"bpd_rrc", "bpd_rrc"),
    (r"bpd_search", "bpd_search"),
    (r"bpd_seq", "bpd_seq"),
    (r"bpd_post", "bpd_post"),
    (r"bpd_regs", "bpd_regs"),
    (r"bss_ingest|bss_ram_ring", "bss_ingest"),
    (r"bss_pss", "bss_pss"),
    (r"bss_peak|bss_cordic", "bss_peak"),
    (r"bss_regs", "bss_regs"),
    (r"bss_fft|bss_grid|bss_ram_grid", "bss_fft"),
    (r"bss_sss|bss_ram_sss", "bss_sss"),
    (r"bss_dmrs", "bss_dmrs"),
    (r"bss_seq", "bss_seq"),
]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-ge", r"(?<![>-])>(?![>=])", ">="),
    ("add-sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub-add", r"(?<![-])-(?![-:>])", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~(?![&|^])", ""),
    ("bitand-or", r"(?<![&])&(?![&])", "|"),
    ("bitor-and", r"(?<![|])\|(?![|])", "&"),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|busy|start|done|req|ack|pending|owned|fire|last|count|enable|"
    r"abort|clear|full|empty|head|tail|half|stall|active|free|release|drain")


def unit_of(path):
    for pattern, unit in UNIT_OF_FILE:
        if re.search(pattern, os.path.basename(path)):
            return unit
    return None


def code_part(line):
    """Statement text without a trailing comment, or None for lines we skip."""
    text = line.split("//")[0].rstrip()
    stripped = text.strip()
    if not stripped or stripped.startswith(("`", "input", "output", "inout", "module", "localparam",
                                            "parameter", "wire [", "reg [", "reg ", "integer",
                                            "genvar", "function", "endfunction", "/*", "*")):
        return None
    # Only the right-hand side of an assignment or a condition is mutated
    return text


def mutate(text):
    """First operator of the fixed list that applies, with the mutated text."""
    if "<=" in text and re.search(r"^\s*\w[\w\[\]:.+*-]*\s*<=", text):
        left, right = text.split("<=", 1)
        prefix = left + "<="
    elif re.search(r"^\s*assign\b", text) and "=" in text:
        left, right = text.split("=", 1)
        prefix = left + "="
    elif re.search(r"^\s*(if|else if|end else if)\s*\(", text):
        prefix, right = "", text
    elif re.search(r"^\s*\w[\w\[\]:.]*\s*=[^=]", text):
        left, right = text.split("=", 1)
        prefix = left + "="
    else:
        return None
    # Constant assignments and the reset branch are left alone, and so is
    # everything inside a bit select, so a mutant changes logic, not widths.
    if "rst_n" in text or re.fullmatch(r"\s*[{}\w'`]*(\{[\w'`]*\{[\w'`]*\}\})?[\w'`]*\s*;?\s*", right):
        return None
    masked = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), right)
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, masked)
        if match:
            new_right = right[:match.start()] + replacement + right[match.end():]
            return name, prefix + new_right
    return None


def candidates():
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".v") or unit_of(name) is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, line in enumerate(handle, 1):
                text = code_part(line)
                if text is None:
                    continue
                result = mutate(text)
                if result is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                rows.append((path, number, kind, result[0], text.strip(), result[1].strip()))
    return rows


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL mutants, each applied to a copy of rtl/\n")
        handle.write("# and run against the test in the last column. Drawn by dv/mutants/mutants.py draw.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken and
            (not args.units or unit_of(c[0]) in args.units)]
    # shuf draws from a fixed byte stream, so the draw repeats for the same seed
    os.makedirs(os.path.join(ROOT, "build", "mutants"), exist_ok=True)
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    block = args.seed.encode()
    with open(source, "wb") as handle:
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    picked = []
    for kind in ("control", "data"):
        lines = "\n".join(f"{c[0]}:{c[1]}" for c in pool if c[2] == kind)
        shuffled = subprocess.run(
            ["shuf", "-n", str(args.count // 2), f"--random-source={source}"],
            input=lines, capture_output=True, text=True, check=True).stdout.split()
        picked += [c for key in shuffled for c in pool if f"{c[0]}:{c[1]}" == key]
    next_id = len(rows) + 1
    for path, number, kind, operator, old, new in picked:
        rows.append({"id": f"M{next_id:02d}", "file": path, "line": number, "kind": kind,
                     "operator": operator, "old": old, "new": new,
                     "test": f"unit_{unit_of(path)}", "result": "not run"})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} mutants into {os.path.relpath(TABLE, ROOT)}")


INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(?:#\s*\(|[A-Za-z_]\w*\s*\()", re.M)


def submodules(path):
    """RTL files below a module and the library cells (SRAM macros) it reaches."""
    files, cells, pending = [], [], [path]
    while pending:
        with open(pending.pop()) as handle:
            text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
        for name in INSTANCE.findall(text):
            source = os.path.join(ROOT, "rtl", name + ".v")
            model = os.path.join(ROOT, "dv", "models", name + ".v")
            if source in files or model in cells:
                continue
            if os.path.isfile(source):
                files.append(source)
                pending.append(source)
            elif os.path.isfile(model):
                cells.append(model)
    return files, cells


def prove_equivalent(row, work, target, timeout):
    """Proves a mutated module equal to the original with eqy."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    config = os.path.join(work, "equiv.eqy")
    # Both sides read the same unchanged submodules. SRAM macros enter as black
    # boxes cut from the port list of their simulation models, because yosys
    # cannot read the models' simulation-only code.
    files, cells = submodules(os.path.join(ROOT, row["file"]))
    include = f"-I{os.path.join(ROOT, 'rtl')}"
    stubs = os.path.join(work, "macros.v")
    with open(stubs, "w") as handle:
        for cell in cells:
            with open(cell) as model:
                header = re.search(r"^module\s.*?\);", model.read(), re.S | re.M).group(0)
            handle.write(f"(* blackbox *)\n{header}\nendmodule\n\n")
    with open(config, "w") as handle:
        for side, path in (("gold", os.path.join(ROOT, row["file"])), ("gate", target)):
            handle.write(f"[{side}]\nread_verilog {stubs}\n")
            for source in files:
                handle.write(f"read_verilog {include} {source}\n")
            # Table ROMs become logic, as the sat strategy skips any memory.
            # Every flop starts at zero on both sides, because with the default
            # undefined start the sat strategy misses differences at flop inputs.
            handle.write(f"read_verilog {include} {path}\nprep -top {module}\n"
                         "memory_map -rom-only\nopt_clean\nzinit -all\n\n")
        # The flop the mutated line drives is no match point, so a mutant that
        # only numbers a counter's states differently is judged at the flops it feeds.
        driven = re.match(r"\s*(?:assign\s+)?(\w+)\s*(?:\[[^\]]*\]\s*)?<?=", row["new"])
        if driven:
            handle.write(f"[match {module}]\ngold-nomatch {driven.group(1)}\n"
                         f"gate-nomatch {driven.group(1)}\n\n")
        # Forty steps let the induction close over a five-bit counter's wrap
        handle.write("[strategy sat]\nuse sat\ndepth 40\n")
    try:
        proof = subprocess.run(["eqy", "-f", config, "-d", os.path.join(work, "eqy")],
                               cwd=work, capture_output=True, text=True, timeout=timeout)
        proved = proof.returncode == 0 and "Successfully proved designs equivalent" in proof.stdout
    except (subprocess.TimeoutExpired, FileNotFoundError):
        proved = False
    return "equivalent (eqy)" if proved else "not proved"


def run_one(row, seed, timeout):
    """Applies one mutant to a copy of rtl/ and dv/ and runs its unit test."""
    unit = row["test"].replace("unit_", "")
    # A waived row keeps its written reason and is not run
    if row["result"].startswith("waived"):
        return row["result"]
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old"]:
        # A line that only moved is found again by its text, if that text is
        # still there exactly once.
        matches = [index + 1 for index, line in enumerate(lines)
                   if line.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            shutil.rmtree(work, ignore_errors=True)
            return "line gone"
        number = matches[0]
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    # A survivor shown equivalent is proved again on every run
    if row["result"].startswith("equivalent") or row["result"] == "not proved":
        result = prove_equivalent(row, work, target, timeout)
        shutil.rmtree(work, ignore_errors=True)
        return result
    # The C++ is compiled without optimization. Most killed mutants stop at
    # their first error within seconds, so the faster build saves more than the
    # slower run costs. The compiler cache, if any, sees paths relative to the
    # work folder, so mutants of one unit share the files they do not change.
    build = subprocess.run(
        ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint",
         "-Wno-style", "-O1", "-j", "2", "-CFLAGS", "-O0", "-f", f"dv/tests/{unit}/files.f",
         "--top-module", f"tb_{unit}", "-Mdir", "obj", "-o", "Vtb"],
        cwd=work, capture_output=True, text=True, env=dict(os.environ, CCACHE_BASEDIR=work))
    if build.returncode != 0:
        result = "no build"
    else:
        try:
            test = subprocess.run([os.path.join(work, "obj", "Vtb"), f"+seed={seed}",
                                   "+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"],
                                  cwd=work, capture_output=True, text=True, timeout=timeout)
            passed = test.returncode == 0 and "TEST PASSED" in test.stdout
            result = "survived" if passed else "killed"
        except subprocess.TimeoutExpired:
            result = "timeout"
    shutil.rmtree(work, ignore_errors=True)
    return result


def source_bytes(list_file):
    """Bytes of source named by a file list, a measure of the build time."""
    total = 0
    with open(os.path.join(ROOT, list_file)) as handle:
        for line in handle:
            words = line.split()
            if words[:1] == ["-f"]:
                total += source_bytes(words[1])
            elif words and os.path.isfile(os.path.join(ROOT, words[0])):
                total += os.path.getsize(os.path.join(ROOT, words[0]))
    return total


def run(args):
    rows = read_table()
    chosen = [row for row in rows
              if (not args.units or row["test"].replace("unit_", "") in args.units) and
              (not args.ids or row["id"] in args.ids)]
    results = os.path.join(ROOT, "build", "mutants", "results.txt")
    if os.path.exists(results):
        os.remove(results)
    cache = os.environ.get("OBJCACHE", "").split()
    if cache and shutil.which(cache[0]) is None:
        print(f"mutants: {cache[0]} is not on PATH", file=sys.stderr)
        return 1

    # The proofs start first, as they take minutes. One mutant of each unit
    # follows, then the rest, the largest unit ahead in both groups. The cache
    # then holds the unchanged files of a unit before its other mutants build.
    size = {row["test"]: source_bytes(f"dv/tests/{row['test'].replace('unit_', '')}/files.f")
            for row in chosen}
    first = {}
    for row in chosen:
        first.setdefault(row["test"], row["id"])
    proof = ("equivalent", "not proved")
    order = sorted(chosen, key=lambda row: (not row["result"].startswith(proof),
                                            row["id"] != first[row["test"]], -size[row["test"]]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, args.seed, args.timeout): row for row in order}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["result"] = future.result()
            print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} {row['result']}",
                  flush=True)
    if args.update:
        write_table(rows)
    os.makedirs(os.path.join(ROOT, "build", "mutants"), exist_ok=True)
    with open(results, "w") as handle:
        for row in chosen:
            # A row that no longer builds or whose line is gone leaves the table
            if row["result"] in ("no build", "line gone"):
                continue
            if row["result"].startswith("waived"):
                handle.write(f"WAIVED mutant_{row['id']} {row['result']}\n")
                continue
            verdict = "PASS" if row["result"] in ("killed", "equivalent (eqy)") else "FAIL"
            handle.write(f"{verdict} mutant_{row['id']} {row['result']}\n")
    summary = {}
    for row in chosen:
        summary[row["result"]] = summary.get(row["result"], 0) + 1
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(summary.items())))
    # A survivor or a wall-clock time-out is not a kill
    return 1 if any(row["result"] in ("survived", "timeout", "not proved") for row in chosen) else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="beysehir-pbch")
    draw_parser.add_argument("--units", nargs="*")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--seed", type=int, default=1)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--update", action="store_true",
                            help="write the results into the table")
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
