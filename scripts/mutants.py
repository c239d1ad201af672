#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run the table.

Draw a unit's share when its own tests first pass. A draw only appends rows and never
changes the rows already in the table, for example:

    python3 scripts/mutants.py draw --unit scope --count 4 \\
        --test "test-top CLUSTER_SMS=4 SMEM_KIB=64 TOP_ONLY=fences" rtl/imd_scope.sv

Run every row, or the rows named, against its test:

    python3 scripts/mutants.py run [--jobs N] [M09 M10 ...]

The test column is a make call in a copy of the tree, or "eqy" for an equivalence proof of the
mutated module against the original with the settings in dv/mutants/<id>.eqy. The tests of a
TOP_ONLY or TOP_CASES list run one at a time in their order, and the first that fails kills
the mutant, so each list starts with its cheapest killer. A test listed in
dv/known_failures.txt fails with or without the mutant, so its failure kills nothing. Rows
whose make calls differ only in TOP_ONLY, TOP_CASES or TB_ARGS share one build with every
mutant switched in at run time. Under make -j the builds and tests take their slots from
make's job server.

A row whose line has moved is found by its old text in the same file and its line number is
updated in the table. Where the text repeats, the row's anchor (the nearest line above it that
appears once in the file) picks the copy. Record the anchors of rows still at their lines with

    python3 scripts/mutants.py anchor

A row leaves the table only when its text is gone from the file or the mutated RTL does not
build.
"""
import argparse, concurrent.futures, csv, hashlib, os, re, select, shutil, signal, subprocess, sys
import threading

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver", "anchor"]
WORK = os.path.join(os.path.abspath(os.environ.get("BUILD", "build")), "mutants")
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

# Failures of the tests listed here are known, so they neither kill a mutant nor fail a baseline
KNOWN_FAILURES = "dv/known_failures.txt"
TEST_STARTED = re.compile(r"^(?:top: running (\S+) on |\[\d+\] (\S+): start$)")
FAIL_LINE = re.compile(r"^FAIL (\S+?):?(?:\s|$)")
CYCLE_LIMIT = re.compile(r"cycle limit reached in (\S+)")
ASSERTION_FAILED = re.compile(r"%(?:Error|Fatal): .*Assertion failed in ")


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
            lines = open(path).read().split("\n")
            mark = anchor_of(lines, int(number))
            if below_anchor(lines, mark, text.strip()) != int(number):
                mark = ""
            added.append({"id": f"M{next_id:02d}", "unit": args.unit, "class": klass,
                          "file": path, "line": number, "old": text.strip(),
                          "new": mutant.strip(), "test": args.test, "waiver": "",
                          "anchor": mark})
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


def anchor_of(lines, number):
    """Return the nearest line above a line that appears once in the file, stripped."""
    counts = {}
    for text in lines:
        counts[text.strip()] = counts.get(text.strip(), 0) + 1
    for index in range(number - 2, -1, -1):
        text = lines[index].strip()
        if text and counts[text] == 1:
            return text
    return ""


def below_anchor(lines, anchor, old):
    """Return the first line with the old text below the anchor, or None."""
    starts = [index for index, text in enumerate(lines) if text.strip() == anchor]
    if len(starts) != 1:
        return None
    for index in range(starts[0] + 1, len(lines)):
        if lines[index].strip() == old:
            return index + 1
    return None


def locate(row, tree):
    """Find the row's old text: at its line, else below its anchor, else the nearest copy."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, f"{row['file']} is gone"
    lines = open(path).read().split("\n")
    recorded = int(row["line"])
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, f"its text is gone from {row['file']}"
    if len(matches) == 1:
        found = matches[0]
        return found, "" if found == recorded else f"moved from line {recorded} to {found}"

    # Repeated text is found below the anchor, the nearest line above it that appears once
    anchored = below_anchor(lines, row["anchor"], row["old"]) if row.get("anchor") else None
    if anchored:
        return anchored, "" if anchored == recorded else (
            f"moved from line {recorded} to {anchored}, found below its anchor")
    if recorded <= len(lines) and lines[recorded - 1].strip() == row["old"]:
        return recorded, ""
    nearest = min(matches, key=lambda number: abs(number - recorded))
    return nearest, (f"moved from line {recorded}, text found on lines "
                     f"{', '.join(map(str, matches))} and not below an anchor, nearest {nearest} taken")


def anchor(args):
    """Record the anchor of every row whose text is still at its recorded line."""
    rows = read_table()
    for row in rows:
        lines = open(row["file"]).read().split("\n")
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            print(f"anchor: {row['id']} is not at {row['file']}:{number}, left without anchor")
            continue
        mark = anchor_of(lines, number)
        if not mark or below_anchor(lines, mark, row["old"]) != number:
            print(f"anchor: {row['id']} has no anchor that finds line {number}")
            continue
        row["anchor"] = mark
    write_table([{field: row.get(field) or "" for field in FIELDS} for row in rows])
    return 0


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
    # Only input ports take an expression, and an assignment pattern needs a type to go into a
    # conditional
    port = re.compile(r"^\.(\w+_i)\s*\((.*)\)(,?)$")
    port_old, port_new = port.match(old), port.match(new)
    if port_old and port_new:
        if port_old.group(1) != port_new.group(1) or "'{" in port_new.group(2) + port_old.group(2):
            return None
        return (f".{port_old.group(1)}({select} ? ({port_new.group(2)}) : "
                f"({port_old.group(2)})){port_old.group(3)}")
    loop = re.compile(r"^for\s*\(([^;]*);([^;]*);([^;]*)\)(\s*begin)$")
    loop_old, loop_new = loop.match(old), loop.match(new)
    if loop_old and loop_new:
        if (loop_old.group(1), loop_old.group(3)) != (loop_new.group(1), loop_new.group(3)):
            return None
        return (f"for ({loop_old.group(1).strip()}; {select} ? ({loop_new.group(2).strip()}) : "
                f"({loop_old.group(2).strip()}); {loop_old.group(3).strip()}){loop_old.group(4)}")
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


class Slots:
    """Job slots: those of the calling make's job server, else a fixed count.

    The first slot is the one make gave this script. Each further slot is a token read from the
    job server's fifo and written back when its work ends, so the builds and tests started here
    share the caller's limit.
    """

    def __init__(self, count):
        self.fd = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
        self.own = threading.Semaphore(1 if self.fd is not None else max(1, count))

    def acquire(self):
        if self.fd is None:
            self.own.acquire()
            return None

        # Poll, so a waiter also sees this script's own slot come free
        while True:
            if self.own.acquire(blocking=False):
                return None
            ready, _, _ = select.select([self.fd], [], [], 1.0)
            if ready:
                try:
                    return os.read(self.fd, 1)
                except BlockingIOError:
                    continue

    def release(self, token):
        if token is None:
            self.own.release()
        else:
            os.write(self.fd, token)


def run_in_group(command, cwd, env, timeout):
    """Run one command in its own process group; on a time-out end the whole group.

    Returns the exit code (None after a time-out), the output, whether it timed out, and the
    CPU seconds of the command and everything it started.
    """
    log = os.path.join(cwd, f".run-{threading.get_ident()}.log")
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGTERM)
        if not ended.wait(30):
            os.killpg(process.pid, signal.SIGKILL)

    ended = threading.Event()
    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    ended.set()
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    output = open(log, errors="replace").read()
    os.unlink(log)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return None, output, True, cpu
    return process.returncode, output, False, cpu


def known_failures():
    """Return the test names listed as known failures."""
    if not os.path.exists(KNOWN_FAILURES):
        return set()
    with open(KNOWN_FAILURES) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def failed_tests(output):
    """Yield the test behind each FAIL line, cycle limit and assertion failure: the names it can
    be listed under, the name of a unit testbench's test or None, and whether a FAIL line
    named it.

    A unit testbench starts a test under its own name but gives its result as the testbench's
    name, an underscore and the test's name. An assertion failure belongs to the test that
    started last, and to none if no test started.
    """
    current = (set(), None, False)
    for line in output.splitlines():
        started = TEST_STARTED.match(line)
        if started:
            current = ({started.group(1)}, None, False) if started.group(1) else (
                set(), started.group(2), False)
            continue
        failed = FAIL_LINE.match(line)
        limit = CYCLE_LIMIT.search(line)
        if failed and limit:
            yield {f"{failed.group(1)}_{limit.group(1)}"}, None, True
        elif failed:
            yield {failed.group(1)}, None, True
        elif ASSERTION_FAILED.search(line):
            yield current


def is_known(names, unit_test, known):
    if names & known:
        return True
    return unit_test is not None and any(entry.endswith("_" + unit_test) for entry in known)


def verdict(code, output, timed_out, timeout):
    if timed_out:
        return "no verdict", f"wall-clock time-out after {timeout} s, which is no kill"
    if BUILD_FAILED.search(output):
        return "no verdict", "the test build failed, which is no kill"
    if TEST_TIMED_OUT.search(output):
        return "no verdict", "a test hit its wall-clock limit, which is no kill"

    # Only a failure outside the known list kills, because a known failure fails with or
    # without the mutant. The FAIL line of a listed test explains a failed exit.
    known = known_failures()
    known_failed = False
    for names, unit_test, result_line in failed_tests(output):
        if not is_known(names, unit_test, known):
            return "killed", ""
        known_failed = known_failed or result_line
    if code != 0 and not known_failed:
        return "killed", ""
    if known_failed:
        return "survived", "only tests listed as known failures failed"
    return "survived", ""


def equivalence(row, gold, gate, log, timeout):
    """Prove the mutated module equivalent to the original with eqy."""
    path = os.path.join(gate, row["file"])
    module = re.search(r"^\s*module\s+(\w+)", open(path).read(), re.M)
    if not module:
        return None, f"no module in {row['file']}", False, 0.0
    # Read each tree by absolute paths from a folder that holds neither, so no path resolves
    # into the wrong tree
    proof = os.path.join(os.path.dirname(log), "proof")
    os.makedirs(proof, exist_ok=True)
    script = os.path.join(proof, "equiv.eqy")
    extra = os.path.join(gold, "dv", "mutants", f"{row['id']}.eqy")
    if not os.path.exists(extra):
        return None, f"no proof settings in dv/mutants/{row['id']}.eqy", False, 0.0
    read = ("read_slang -D SYNTHESIS --dir-prefix {0}/ -f {0}/rtl/imd.f --top {1}\n"
            "prep -top {1}\n")
    with open(script, "w") as handle:
        handle.write(f"[gold]\n{read.format(gold, module.group(1))}\n")
        handle.write(f"[gate]\n{read.format(gate, module.group(1))}\n")
        handle.write(open(extra).read())
    return run_in_group(["eqy", "-f", script, "-d", os.path.join(proof, "eqy")], proof,
                        dict(os.environ, TMPDIR="/tmp"), timeout)


SELECTION = ("TOP_CASES=", "TOP_ONLY=", "TB_ARGS=")


def test_plan(test, root):
    """Split a row's make call into its build part, its cases file, its tests in order and the
    run arguments of a unit testbench.

    The tests are the labels of TOP_ONLY, else those of TOP_CASES, else None for a make call
    that runs one testbench whole. TB_ARGS picks tests of a unit testbench at run time, so it
    is no part of the build either.
    """
    words = test.split()
    base = [word for word in words if not word.startswith(SELECTION)]
    cases = next((word.split("=", 1)[1] for word in words if word.startswith("TOP_CASES=")), None)
    only = next((word.split("=", 1)[1] for word in words if word.startswith("TOP_ONLY=")), None)
    tb_args = next((word.split("=", 1)[1] for word in words if word.startswith("TB_ARGS=")), None)
    if only:
        return base, cases, only.split(","), tb_args
    if cases:
        with open(os.path.join(root, cases)) as handle:
            return base, cases, [line.split()[0] for line in handle
                                 if line.strip() and not line.startswith("#")], tb_args
    return base, None, None, tb_args


def test_call(base, cases, labels, tb_args, build):
    # Name the copy's build folder on the command line, because a BUILD given to the calling
    # make reaches this make through MAKEFLAGS and would outrank the environment
    call = ["make", "--no-print-directory", f"BUILD={build}"] + base
    if cases:
        call.append(f"TOP_CASES={cases}")
    if labels:
        call.append(f"TOP_ONLY={','.join(labels)}")
    if tb_args:
        call.append(f"TB_ARGS={tb_args}")
    return call


def run_row(row, work, env, timeout, log):
    """Run a row's tests in their order and stop at the first that kills the mutant."""
    base, cases, labels, tb_args = test_plan(row["test"], work)
    spent = 0.0
    problems = []
    for label in labels or [None]:
        call = test_call(base, cases, [label] if label else None, tb_args, env["BUILD"])
        code, output, timed_out, cpu = run_in_group(call, work, env, timeout)
        spent += cpu
        with open(log, "a") as handle:
            handle.write(output)
        result, note = verdict(code, output, timed_out, timeout)
        name = label or row["test"]
        if result == "killed":
            return "killed", name, spent
        if result == "no verdict":
            problems.append(f"{name}: {note}")
            if BUILD_FAILED.search(output):
                break
    if problems:
        return "no verdict", "; ".join(problems), spent
    return "survived", "", spent


def run_group(rows, tree, timeout, shared, slots):
    """Run the rows that share one test build; returns (row, verdict, note, cpu) of each."""
    key = rows[0]["_group"]
    results = []
    token = slots.acquire()
    try:
        if shared:
            return run_shared(rows, tree, timeout, key, slots)
        for row in rows:
            results.append(run_alone(row, tree, timeout))
        return results
    finally:
        slots.release(token)


def run_shared(rows, tree, timeout, key, slots):
    work = os.path.join(WORK, f"group-{key}")
    copy_tree(tree, work)
    select_file = selector_package(work)
    for row in rows:
        replace_line(work, row, row["_number"], row["_guarded"])
    env = dict(os.environ, BUILD=os.path.join(work, "build"), ROOT=work, TB_ARGS="+stop_on_fail")

    # Build once and check that the copy passes every test of its rows with no mutant selected,
    # once for each set of run arguments
    with open(select_file, "w") as handle:
        handle.write("0\n")
    plans = {}
    for row in rows:
        base, cases, labels, tb_args = test_plan(row["test"], work)
        known = plans.setdefault((tuple(base), cases, tb_args), [])
        if known is not None:
            plans[(tuple(base), cases, tb_args)] = None if labels is None else known + [
                label for label in labels if label not in known]
    print(f"mutants: building {key} with {len(rows)} mutants, none selected", flush=True)
    spent = 0.0
    for (base, cases, tb_args), labels in plans.items():
        code, output, timed_out, cpu = run_in_group(
            test_call(list(base), cases, labels, tb_args, env["BUILD"]), work, env, timeout)
        spent += cpu
        open(os.path.join(work, "baseline.log"), "a").write(output)
        result, note = verdict(code, output, timed_out, timeout)
        if BUILD_FAILED.search(output):
            print(f"mutants: shared build of {key} failed after {spent:.0f} s CPU, "
                  "building each row alone", flush=True)
            return [run_alone(row, tree, timeout) for row in rows]
        if result != "survived":
            note = note or f"the copy with no mutant selected fails {' '.join(base)}"
            return [(row, "no verdict", note, 0.0) for row in rows]
    print(f"mutants: {key} built and passed with none selected in {spent:.0f} s CPU", flush=True)

    # Select each mutant in turn
    results = []
    for row in rows:
        with open(select_file, "w") as handle:
            handle.write(f"{int(row['id'][1:])}\n")
        print(f"mutants: running {row['id']} in the shared build of {key}", flush=True)
        results.append((row,) + run_row(row, work, env, timeout,
                                        os.path.join(work, f"{row['id']}.log")))
    return results


def run_alone(row, tree, timeout):
    work = row["_work"]
    env = dict(os.environ, BUILD=os.path.join(work, "build"), ROOT=work, TB_ARGS="+stop_on_fail")
    problem = lint(work)
    if problem is None:
        return row, "no verdict", "Verilator stopped without an error message", 0.0
    if problem:
        return row, "leaves", f"it does not build: {problem}", 0.0
    print(f"mutants: running {row['id']} alone", flush=True)
    log = os.path.join(work, f"{row['id']}.log")
    if row["test"].split()[0] != "eqy":
        return (row,) + run_row(row, work, env, timeout, log)
    code, output, timed_out, cpu = equivalence(row, tree, work, log, timeout)
    open(log, "w").write(output or "")
    if code is None and not timed_out:
        return row, "no verdict", output, cpu
    if timed_out:
        return row, "no verdict", f"proof timed out after {timeout} s", cpu
    if code == 0:
        return row, "equivalent", "proved equivalent by eqy", cpu
    if code != 2:
        return row, "no verdict", f"eqy ended with exit code {code}, not a failed proof", cpu
    return row, "survived", "eqy found no proof, see the log", cpu


def group_key(test):
    """Rows whose make calls differ only in the test selection share one build."""
    words = [word for word in test.split() if not word.startswith(SELECTION)]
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
        if note:
            print(f"mutants: {row['id']} {note}", flush=True)
        row["line"] = str(number)
        row["_number"] = number
        row["_work"] = os.path.join(WORK, row["id"])
        copy_tree(tree, row["_work"])
        replace_line(row["_work"], row, number, row["new"])
        located.append(row)

    # Group rows that can share one build with the mutant picked at run time
    groups = {}
    for row in located:
        row["_guarded"] = None if row["test"].split()[0] == "eqy" else guarded(row)
        row["_group"] = group_key(row["test"]) if row["_guarded"] else row["id"]
        groups.setdefault(row["_group"], []).append(row)
    work_items = [(rows_of_group, len(rows_of_group) > 1 and not args.alone)
                  for rows_of_group in groups.values()]
    work_items.sort(key=lambda item: -len(item[0]))
    slots = Slots(args.jobs)
    print(f"mutants: {len(located)} mutants in {len(work_items)} builds, "
          + ("sharing the job slots of make" if slots.fd is not None else f"{args.jobs} at once"),
          flush=True)

    with concurrent.futures.ThreadPoolExecutor(len(work_items) or 1) as pool:
        futures = [pool.submit(run_group, items, tree, args.timeout, shared, slots)
                   for items, shared in work_items]
        for future in concurrent.futures.as_completed(futures):
            for row, result, note, cpu in future.result():
                label = f"mutant-{row['id']}"
                where = f"{row['file']}:{row['line']}"
                spent = f"(cpu {cpu:.1f} s)"
                if result == "leaves":
                    leaving[row["id"]] = note
                elif result == "killed":
                    print(f"PASS {label} killed by {note} {spent}", flush=True)
                elif result == "equivalent":
                    print(f"PASS {label} {note} {spent}", flush=True)
                elif row["waiver"] and result == "survived":
                    print(f"PASS {label} waived: {row['waiver']} {spent}", flush=True)
                else:
                    failures += 1
                    print(f"FAIL {label} {result} {where} {note} {spent}".replace("  ", " "),
                          flush=True)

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
        updated.append({field: row.get(field) or "" for field in FIELDS})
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
    r.add_argument("--jobs", type=int, default=4,
                   help="builds at once when not run under make -j")
    r.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    r.add_argument("--alone", action="store_true", help="build every row on its own")
    r.add_argument("only", nargs="*")
    sub.add_parser("anchor", help="record the anchor of each row still at its line")
    args = parser.parse_args()
    sys.exit({"draw": draw, "run": run, "anchor": anchor}[args.command](args))


if __name__ == "__main__":
    main()
