#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run the table.

Draw a unit's share when its own tests first pass. A draw only appends rows and never
changes the rows already in the table, for example:

    python3 scripts/mutants.py draw --unit scope --count 4 \\
        --test "test-top CLUSTER_SMS=4 SMEM_KIB=64 TOP_ONLY=fences" rtl/imd_scope.sv

Run every row, or the rows named, against its test:

    python3 scripts/mutants.py run [--jobs N] [M09 M10 ...]

The test column is a make call in a copy of the tree, or "eqy" for an equivalence proof of the
mutated module against the original with the settings in dv/mutants/<id>.eqy. A row whose
line has moved is found by its old text in the same file and its line number is updated in
the table. A row leaves the table only when its text is gone from the file or the mutated RTL
does not build.
"""
import argparse, concurrent.futures, csv, hashlib, os, re, shutil, signal, subprocess, sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]
WORK = os.path.abspath(os.path.join("build", "mutants"))
LINT_BUILD = "rtl/build_4sm_64k.f"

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

# Output of a test build that failed, as opposed to a test that failed
BUILD_FAILED = re.compile(r"FAIL .*\(build|did not build|build failed|%Error: Exiting due to|"
                          r"\.(cpp|h):\d+:\d+: error:|Killed signal terminated")
# The top-level run script's own wall-clock limit
TEST_TIMED_OUT = re.compile(r"no result line \(exit 124\)")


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
    source = os.path.join(WORK, f"seed-{tag.replace('/', '_')}")
    os.makedirs(WORK, exist_ok=True)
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
    taken_text = {(row["file"], row["old"]) for row in rows}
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
            if mutant is None or mutant == text or (path, text.strip()) in taken_text:
                continue
            added.append({"id": f"M{next_id:02d}", "unit": args.unit, "class": klass,
                          "file": path, "line": number, "old": text.strip(),
                          "new": mutant.strip(), "test": args.test, "waiver": ""})
            taken_text.add((path, text.strip()))
            next_id += 1
            want -= 1
    if want:
        print(f"draw: only {args.count - want} lines of {args.count} found for {args.unit}")
    write_table(rows + added)
    for row in added:
        print(f"drew {row['id']} {row['file']}:{row['line']} ({row['class']})")
    return 0


# ---------------------------------------------------------------------------------------------
# Running

def snapshot():
    """Copy the tracked files of the working tree, so the table and the RTL agree."""
    tree = os.path.join(WORK, "tree")
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    files = subprocess.run(["git", "ls-files", "-z"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "--null", "-T", "-", "-cf", os.path.join(WORK, "tree.tar")],
                   input=files, check=True)
    subprocess.run(["tar", "-xf", os.path.join(WORK, "tree.tar"), "-C", tree], check=True)
    return tree


def locate(row, tree):
    """Find the row's old text: at its line, else moved to a unique line of the same file."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, f"{row['file']} is gone"
    lines = open(path).read().split("\n")
    recorded = int(row["line"])
    if recorded <= len(lines) and lines[recorded - 1].strip() == row["old"]:
        return recorded, ""
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, f"its text is gone from {row['file']}"
    if len(matches) == 1:
        return matches[0], f"moved from line {recorded} to {matches[0]}"
    nearest = min(matches, key=lambda number: abs(number - recorded))
    return nearest, (f"moved from line {recorded}, text found on lines "
                     f"{', '.join(map(str, matches))}, nearest {nearest} taken")


def copy_tree(tree, work):
    """Link a copy of the snapshot; files are replaced, never written in place."""
    shutil.rmtree(work, ignore_errors=True)
    subprocess.run(["cp", "-al", tree, work], check=True)


def replace_line(work, row, number, text):
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + text
    os.unlink(path)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def guarded(row):
    """Return the mutant line switched on at run time by its number, or None for other shapes."""
    number = int(row["id"][1:])
    select = f"(imd_mutant_pkg::selected == {number})"
    old = row["old"].split("//")[0].strip()
    new = row["new"].split("//")[0].strip()
    if old.startswith("assign ") and new.startswith("assign "):
        old_lhs, old_rhs = split_assignment(old[len("assign "):])
        new_lhs, new_rhs = split_assignment(new[len("assign "):])
        if old_lhs and old_lhs == new_lhs:
            return f"assign {old_lhs} = {select} ? ({new_rhs}) : ({old_rhs});"
        return None
    condition = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)$", old)
    if condition:
        changed = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)$", new)
        if changed and changed.group(1) == condition.group(1):
            return (f"{condition.group(1)}({select} ? ({changed.group(2)}) : "
                    f"({condition.group(2)})){condition.group(3)}")
        return None
    statement = re.compile(r"^[\w.\[\]:+\-' ]+(<=|=)[^=].*;$")
    if statement.match(old) and statement.match(new) and not re.match(r"^(if|else|case)\b", old):
        return f"begin if {select} {new} else {old} end"
    return None


def split_assignment(text):
    match = re.match(r"^([^=]+?)\s*=(?!=)\s*(.*);$", text)
    return (match.group(1).strip(), match.group(2)) if match else (None, None)


def selector_package(work):
    """Append the run-time mutant selector to the copy's package file."""
    path = os.path.join(work, "rtl", "imd_pkg.sv")
    text = open(path).read()
    os.unlink(path)
    select_file = os.path.join(work, "mutant.selected")
    with open(path, "w") as handle:
        handle.write(text + f"""
package imd_mutant_pkg;
  function automatic int unsigned read_selected();
    int fd;
    int unsigned value;
    value = 0;
    fd = $fopen("{select_file}", "r");
    if (fd != 0) begin
      void'($fscanf(fd, "%d", value));
      $fclose(fd);
    end
    return value;
  endfunction
  int unsigned selected = read_selected();
endpackage
""")
    return select_file


def lint(work):
    """Return the first compile error of the mutated RTL, "" if it builds, None if lint crashed."""
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "-f", LINT_BUILD, "--top-module", "imd_top"],
                            cwd=work, capture_output=True, text=True)
    if result.returncode == 0:
        return ""
    errors = [line for line in result.stderr.splitlines() if line.startswith("%Error")]
    return errors[0] if errors else None


def run_in_group(command, cwd, env, timeout):
    """Run one command in its own process group; on a time-out end the whole group."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output, False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        return None, output, True


def verdict(code, output, timed_out, timeout):
    if timed_out:
        return "no verdict", f"wall-clock time-out after {timeout} s, which is no kill"
    if BUILD_FAILED.search(output):
        return "no verdict", "the test build failed, which is no kill"
    if TEST_TIMED_OUT.search(output):
        return "no verdict", "a test hit its wall-clock limit, which is no kill"
    if code != 0:
        return "killed", ""
    return "survived", ""


def equivalence(row, gold, gate, log, timeout):
    """Prove the mutated module equivalent to the original with eqy."""
    path = os.path.join(gate, row["file"])
    module = re.search(r"^\s*module\s+(\w+)", open(path).read(), re.M)
    if not module:
        return None, f"no module in {row['file']}", False
    # Read each tree by absolute paths from a folder that holds neither, so no path resolves
    # into the wrong tree
    proof = os.path.join(os.path.dirname(log), "proof")
    os.makedirs(proof, exist_ok=True)
    script = os.path.join(proof, "equiv.eqy")
    extra = os.path.join(gold, "dv", "mutants", f"{row['id']}.eqy")
    if not os.path.exists(extra):
        return None, f"no proof settings in dv/mutants/{row['id']}.eqy", False
    read = ("read_slang -D SYNTHESIS --dir-prefix {0}/ -f {0}/rtl/imd.f --top {1}\n"
            "prep -top {1}\n")
    with open(script, "w") as handle:
        handle.write(f"[gold]\n{read.format(gold, module.group(1))}\n")
        handle.write(f"[gate]\n{read.format(gate, module.group(1))}\n")
        handle.write(open(extra).read())
    return run_in_group(["eqy", "-f", script, "-d", os.path.join(proof, "eqy")], proof, None,
                        timeout)


def run_group(rows, tree, timeout, shared):
    """Run the rows that share one test build; yields (row, verdict, note)."""
    key = rows[0]["_group"]
    results = []
    if shared:
        work = os.path.join(WORK, f"group-{key}")
        copy_tree(tree, work)
        select_file = selector_package(work)
        for row in rows:
            replace_line(work, row, row["_number"], row["_guarded"])
        env = dict(os.environ, BUILD=os.path.join(work, "build"), ROOT=work)

        # Build once and check that the copy passes every test with no mutant selected
        with open(select_file, "w") as handle:
            handle.write("0\n")
        print(f"mutants: building {key} with {len(rows)} mutants, none selected", flush=True)
        tests = sorted({row["test"] for row in rows})
        for test in tests:
            code, output, timed_out = run_in_group(["make", "--no-print-directory"] +
                                                   test.split(), work, env, timeout)
            open(os.path.join(work, "baseline.log"), "a").write(output)
            result, note = verdict(code, output, timed_out, timeout)
            if BUILD_FAILED.search(output):
                print(f"mutants: shared build of {key} failed, building each row alone",
                      flush=True)
                return run_group(rows, tree, timeout, False)
            if result != "survived":
                note = note or f"the copy with no mutant selected fails {test}"
                return [(row, "no verdict", note) for row in rows]

        # Select each mutant in turn
        for row in rows:
            with open(select_file, "w") as handle:
                handle.write(f"{int(row['id'][1:])}\n")
            print(f"mutants: running {row['id']} in the shared build of {key}", flush=True)
            code, output, timed_out = run_in_group(["make", "--no-print-directory"] +
                                                   row["test"].split(), work, env, timeout)
            open(os.path.join(work, f"{row['id']}.log"), "w").write(output)
            results.append((row,) + verdict(code, output, timed_out, timeout))
        return results
    for row in rows:
        work = row["_work"]
        env = dict(os.environ, BUILD=os.path.join(work, "build"), ROOT=work)
        problem = lint(work)
        if problem is None:
            results.append((row, "no verdict", "Verilator stopped without an error message"))
            continue
        if problem:
            results.append((row, "leaves", f"it does not build: {problem}"))
            continue
        print(f"mutants: running {row['id']} alone", flush=True)
        if row["test"].split()[0] == "eqy":
            code, output, timed_out = equivalence(row, tree, work,
                                                  os.path.join(work, "eqy.log"), timeout)
            open(os.path.join(work, f"{row['id']}.log"), "w").write(output or "")
            if code is None and not timed_out:
                results.append((row, "no verdict", output))
            elif timed_out:
                results.append((row, "no verdict", f"proof timed out after {timeout} s"))
            elif code == 0:
                results.append((row, "equivalent", "proved equivalent by eqy"))
            elif code != 2:
                results.append((row, "no verdict", f"eqy ended with exit code {code}, not a failed proof"))
            else:
                results.append((row, "survived", "eqy found no proof, see the log"))
            continue
        code, output, timed_out = run_in_group(["make", "--no-print-directory"] +
                                               row["test"].split(), work, env, timeout)
        open(os.path.join(work, f"{row['id']}.log"), "w").write(output)
        results.append((row,) + verdict(code, output, timed_out, timeout))
    return results


def group_key(test):
    """Rows whose make calls differ only in the test selection share one build."""
    words = [word for word in test.split() if not word.startswith(("TOP_CASES=", "TOP_ONLY="))]
    return re.sub(r"[^\w]+", "_", "_".join(words)).strip("_")


def run(args):
    table = read_table()
    rows = [row for row in table if not args.only or row["id"] in args.only]
    unknown = set(args.only) - {row["id"] for row in rows}
    failures = 0
    for name in sorted(unknown):
        print(f"FAIL mutant-{name} is not in the table", flush=True)
        failures += 1
    print(f"mutants: copying the tree and applying {len(rows)} mutants", flush=True)
    tree = snapshot()
    leaving = {}

    # Find each row and apply it to its own copy
    located = []
    for row in rows:
        number, note = locate(row, tree)
        if number is None:
            leaving[row["id"]] = note
            continue
        if number != int(row["line"]):
            print(f"mutants: {row['id']} {note}", flush=True)
            row["line"] = str(number)
        row["_number"] = number
        row["_work"] = os.path.join(WORK, row["id"])
        copy_tree(tree, row["_work"])
        replace_line(row["_work"], row, number, row["new"])
        located.append(row)

    runnable = located

    # Group rows that can share one build with the mutant picked at run time
    groups = {}
    for row in runnable:
        row["_guarded"] = None if row["test"].split()[0] == "eqy" else guarded(row)
        row["_group"] = group_key(row["test"]) if row["_guarded"] else row["id"]
        groups.setdefault(row["_group"], []).append(row)
    work_items = [(rows_of_group, len(rows_of_group) > 1 and not args.alone)
                  for rows_of_group in groups.values()]
    work_items.sort(key=lambda item: -len(item[0]))
    print(f"mutants: {len(runnable)} mutants in {len(work_items)} builds", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = [pool.submit(run_group, items, tree, args.timeout, shared)
                   for items, shared in work_items]
        for future in concurrent.futures.as_completed(futures):
            for row, result, note in future.result():
                label = f"mutant-{row['id']}"
                where = f"{row['file']}:{row['line']}"
                if result == "leaves":
                    leaving[row["id"]] = note
                elif result == "killed":
                    print(f"PASS {label} killed by {row['test']}", flush=True)
                elif result == "equivalent":
                    print(f"PASS {label} {note}", flush=True)
                elif row["waiver"] and result == "survived":
                    print(f"PASS {label} waived: {row['waiver']}", flush=True)
                else:
                    failures += 1
                    print(f"FAIL {label} {result} {where} {note}".rstrip(), flush=True)

    # Update the table as it stands now: moved lines and rows that leave
    for name, reason in sorted(leaving.items()):
        print(f"mutants: {name} leaves the table because {reason}", flush=True)
    moved = {row["id"]: row["line"] for row in located}
    updated = []
    for row in read_table():
        if row["id"] in leaving:
            continue
        if row["id"] in moved:
            row["line"] = moved[row["id"]]
        updated.append({field: row[field] for field in FIELDS})
    write_table(updated)
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw", help="append a unit's share of rows to the table")
    d.add_argument("--unit", required=True)
    d.add_argument("--test", required=True, help="make call that the rows run against")
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--seed", default="imd")
    d.add_argument("files", nargs="+")
    r = sub.add_parser("run", help="run the rows against their tests")
    r.add_argument("--jobs", type=int, default=4, help="builds at once")
    r.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    r.add_argument("--alone", action="store_true", help="build every row on its own")
    r.add_argument("only", nargs="*")
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))


if __name__ == "__main__":
    main()
