#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run the table."""
import argparse, concurrent.futures, csv, hashlib, os, re, shutil, subprocess, sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]

# Fault operators, tried in a seeded order on each drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (" & ", " | "), (" | ", " & "), (" ^ ", " | "), (" < ", " <= "),
    (" > ", " >= "), ("'0", "'1"), ("!", ""), ("~", ""),
]
CONTROL = re.compile(r"\b(if|case)\b|\?|valid|ready|state|count|credit|grant|hold|busy|ptr|"
                     r"full|empty|pending|done|live|stall|retire|age|oldest")
SKIP = re.compile(r"^\s*(//|localparam|parameter|input|output|inout|logic|typedef|import|"
                  r"module|endmodule|end|begin|`|\)|\(|function|endfunction|assert|assume|cover)")


def candidate_lines(path):
    """Yield (number, text) of logic lines outside assertion blocks."""
    in_checks = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if text.strip().startswith("`endif"):
                    in_checks = False
                continue
            if SKIP.match(text) or not text.strip() or "=" not in text and " if " not in text:
                continue
            yield number, text.rstrip("\n")


def mutate(text, rng_order):
    code = text.split("//")[0]
    for index in rng_order:
        old, new = OPERATORS[index]
        if old == "!" and not re.search(r"!(?!=)", code):
            continue
        if old != "!" and old not in code:
            continue
        if old == "!":
            position = re.search(r"!(?!=)", code).start()
            return text[:position] + text[position + 1:]
        position = code.index(old)
        return text[:position] + new + text[position + len(old):]
    return None


def shuffled(items, seed, tag):
    """Shuffle lines with shuf, seeded so a draw can be repeated."""
    source = os.path.join("build", "mutants", f"seed-{tag}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        block = hashlib.sha256(f"{seed}:{tag}".encode()).digest()
        for _ in range(4096):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def write_table(rows):
    with open(TABLE) as handle:
        header = [line for line in handle if line.startswith("#")]
    with open(TABLE, "w") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    added = []
    for klass, want in (("control", args.count - args.count // 2), ("data", args.count // 2)):
        pool = []
        for path in args.files:
            for number, text in candidate_lines(path):
                is_control = bool(CONTROL.search(text))
                if is_control == (klass == "control") and (path, str(number)) not in taken:
                    pool.append(f"{path}:{number}")
        for entry in shuffled(pool, args.seed, f"{args.unit}-{klass}"):
            if want == 0:
                break
            path, number = entry.rsplit(":", 1)
            text = open(path).read().splitlines()[int(number) - 1]
            order = [int(i) for i in shuffled([str(i) for i in range(len(OPERATORS))],
                                              args.seed, entry)]
            mutant = mutate(text, order)
            if mutant is None or mutant == text:
                continue
            added.append({"id": f"M{next_id:02d}", "unit": args.unit, "class": klass,
                          "file": path, "line": number, "old": text.strip(),
                          "new": mutant.strip(), "test": args.test, "waiver": ""})
            next_id += 1
            want -= 1
    write_table(rows + added)
    for row in added:
        print(f"drew {row['id']} {row['file']}:{row['line']} ({row['class']})")


def run_one(row, timeout):
    work = os.path.abspath(os.path.join("build", "mutants", row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    archive = subprocess.run(["git", "archive", "--format=tar", "HEAD"], capture_output=True,
                             check=True).stdout
    subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return row, "gone", "line text no longer matches"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    env = dict(os.environ, BUILD=os.path.join(work, "build"), ROOT=work)
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-f", "rtl/build_4sm_64k.f", "--top-module", "imd_top"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "nobuild", lint.stderr.strip().splitlines()[0] if lint.stderr else ""
    try:
        test = subprocess.run(["make", "--no-print-directory"] + row["test"].split(), cwd=work, env=env,
                              capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock time-out, which is no kill"
    output = test.stdout + test.stderr
    if re.search(r"FAIL .*\(build|did not build|build failed", output):
        return row, "nobuild", "test build failed"
    if test.returncode != 0:
        return row, "killed", ""
    return row, "survived", ""


def run(args):
    rows = [row for row in read_table() if not args.only or row["id"] in args.only]
    survivors = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, note in pool.map(lambda r: run_one(r, args.timeout), rows):
            label = f"mutant-{row['id']}"
            if verdict == "killed":
                print(f"PASS {label} killed by {row['test']}", flush=True)
            elif row["waiver"]:
                print(f"PASS {label} waived: {row['waiver']}", flush=True)
            else:
                survivors += 1
                print(f"FAIL {label} {verdict} {row['file']}:{row['line']} {note}", flush=True)
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--unit", required=True)
    d.add_argument("--test", required=True)
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--seed", default="imd")
    d.add_argument("files", nargs="+")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--timeout", type=int, default=600)
    r.add_argument("only", nargs="*")
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))


if __name__ == "__main__":
    main()
