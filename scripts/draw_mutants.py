#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL_DIR = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ("id", "file", "line", "old", "new", "operator", "test", "context")
CONTEXT_LINES = 3

# Fault operators, tried in this order
OPERATORS = (
    "eq-to-ne",
    "ne-to-eq",
    "and-to-or",
    "or-to-and",
    "plus-to-minus",
    "minus-to-plus",
    "const-off-by-one",
    "invert-condition",
    "swap-ternary",
    "reset-stuck",
    "lt-to-le",
    "ge-to-gt",
    "drop-not",
)

# Test that must catch a fault, by unit and then by words on the line
TESTS = {
    "bol_host_regs.v": [
        (r"err|irq|count|overrun|framing|no_code", "test_ports::test_errors_irq_counters"),
        (r"", "test_ports::test_register_access"),
    ],
    "bol_table_loader.v": [
        (r"viol|kind|weight|mask|index|range|order", "test_ports::test_violation_kinds"),
        (r"written|geometry|commit|refus", "test_ports::test_commit_refusals"),
        (r"", "test_ports::test_table_port_errors"),
    ],
    "bol_syn_ingest.v": [(r"", "test_corners::test_framing_error_under_stall")],
    "bol_cor_output.v": [(r"", "test_corners::test_stall_identical_beats")],
    "bol_fifo.v": [(r"", "test_corners::test_stall_identical_beats")],
    "bol_term_ctrl.v": [
        (r"cap", "test_corners::test_flip_cap"),
        (r"zero", "test_corners::test_zero_syndrome_latency"),
        (r"", "test_corners::test_deadline_sweep"),
    ],
    "bol_top.v": [(r"", "test_ports::test_random_handshakes")],
    "bol_collector.v": [(r"", "test_corners::test_hash_set_burst")],
    "bol_collector_walk.v": [(r"", "test_corners::test_hash_set_burst")],
    "bol_collector_dispatch.v": [(r"", "test_corners::test_hash_set_burst")],
    "bol_hash_set.v": [(r"", "test_corners::test_hash_set_burst")],
}
DEFAULT_TEST = "test_corners::test_exact_ties"

CONTROL_WORDS = re.compile(r"\b(if|else|case|casez)\b|state|valid|ready|enable|_en\b")
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|`|for\s*\(|"
    r"initial|function|endfunction|task|endtask|generate|endgenerate|\$)"
)


def say(message):
    print(f"draw_mutants: {message}", flush=True)


# Line classes


def code_part(text):
    return text.split("//")[0].rstrip()


def classify(path):
    # Mark each line as control (inside an always block, with a branch or a
    # handshake or state name) or other
    lines = path.read_text().splitlines()
    kinds = {}
    depth = 0
    in_always = False
    for number, raw in enumerate(lines, start=1):
        text = code_part(raw)
        stripped = text.strip()
        if not stripped:
            continue
        starts_always = re.search(r"\balways\b", stripped) is not None
        if starts_always:
            in_always = True
            depth = 0
        inside = in_always
        depth += len(re.findall(r"\b(begin|case|casez)\b", stripped))
        depth -= len(re.findall(r"\b(end|endcase)\b", stripped))
        if in_always and depth <= 0 and not starts_always and (";" in stripped or re.search(r"\bend\b", stripped)):
            in_always = False
        if starts_always or SKIP_LINE.match(stripped):
            continue
        if re.fullmatch(r"(end|begin|endcase|else|default\s*:|else\s+begin|end\s+else(\s+begin)?)", stripped):
            continue
        kinds[number] = "control" if inside and CONTROL_WORDS.search(stripped) else "other"
    return lines, kinds


# Operators


def outside_brackets(text, index):
    return text[:index].count("[") == text[:index].count("]")


def replace_at(text, start, end, new):
    return text[:start] + new + text[end:]


def first_match(pattern, text, bracket_free=True):
    for match in re.finditer(pattern, text):
        if not bracket_free or outside_brackets(text, match.start()):
            return match
    return None


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def rhs_start(text):
    # Skip the target of an assignment, so only the driving expression mutates
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    if match and not re.match(r"\s*(if|else)\b", text):
        return match.end()
    return 0


def mutate(text, operator, in_reset):
    code = code_part(text)
    base = rhs_start(code)
    body = code[base:]

    def at(match, new):
        return replace_at(code, base + match.start(), base + match.end(), new) + text[len(code):]

    if operator == "eq-to-ne":
        match = first_match(r"(?<![=!<>])==(?!=)", body)
        return at(match, "!=") if match else None
    if operator == "ne-to-eq":
        match = first_match(r"!=(?!=)", body)
        return at(match, "==") if match else None
    if operator == "and-to-or":
        match = first_match(r"&&|(?<![&(~{\s])\s*&(?!&)", body) or first_match(r"\s&\s", body)
        if match:
            return at(match, match.group(0).replace("&&", "||").replace("&", "|"))
        return None
    if operator == "or-to-and":
        match = first_match(r"\|\||\s\|\s", body)
        if match:
            return at(match, match.group(0).replace("||", "&&").replace("|", "&"))
        return None
    if operator == "plus-to-minus":
        match = first_match(r"\s\+\s", body)
        return at(match, " - ") if match else None
    if operator == "minus-to-plus":
        match = first_match(r"\s-\s", body)
        return at(match, " + ") if match else None
    if operator == "const-off-by-one":
        match = first_match(r"(\d+)'d(\d+)|(?<![\w'.$])(\d+)(?![\w'.])", body)
        if not match:
            return None
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2))
            new_value = value + 1 if value + 1 < 1 << width else value - 1
            return at(match, f"{width}'d{new_value}")
        return at(match, str(int(match.group(3)) + 1))
    if operator == "invert-condition":
        match = re.search(r"\bif\s*\(", code)
        if not match:
            return None
        close = matching_paren(code, match.end() - 1)
        if close is None:
            return None
        condition = code[match.end():close]
        return code[:match.end()] + "!(" + condition + ")" + code[close:] + text[len(code):]
    if operator == "swap-ternary":
        question = first_match(r"\?", body)
        if not question:
            return None
        depth = 0
        for index in range(question.end(), len(body)):
            char = body[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
            elif char == ":" and depth == 0:
                end = body.find(";", index)
                end = len(body) if end < 0 else end
                first = body[question.end():index]
                second = body[index + 1:end]
                if not first.strip() or not second.strip() or "?" in second:
                    return None
                new_body = body[:question.end()] + " " + second.strip() + " : " + first.strip() + body[end:]
                return code[:base] + new_body + text[len(code):]
        return None
    if operator == "reset-stuck":
        if not in_reset:
            return None
        match = re.search(r"<=\s*(.+);", code)
        if not match:
            return None
        value = match.group(1).strip()
        zero = re.fullmatch(r"(\d+)'[bdh]0+|0|'0|\{(\w+)\{1'b0\}\}", value)
        one = re.fullmatch(r"1'b1", value)
        if zero:
            if zero.group(2):
                new = "{" + zero.group(2) + "{1'b1}}"
            elif zero.group(1):
                new = f"{zero.group(1)}'d1"
            else:
                new = "1"
        elif one:
            new = "1'b0"
        else:
            sized = re.fullmatch(r"(\d+)'d(\d+)", value)
            if not sized:
                return None
            new = f"{sized.group(1)}'d{int(sized.group(2)) ^ 1}"
        return code[:match.start(1)] + new + code[match.end(1):] + text[len(code):]
    if operator == "lt-to-le":
        match = first_match(r"(?<![<=])<(?![<=])", body)
        if match:
            return at(match, "<=")
        match = first_match(r"(?<![>=-])>(?![>=])", body)
        return at(match, ">=") if match else None
    if operator == "ge-to-gt":
        match = first_match(r">=", body)
        return at(match, ">") if match else None
    if operator == "drop-not":
        match = first_match(r"!(?!=)|~(?![&|^])", body)
        return at(match, "") if match else None
    raise ValueError(operator)


def reset_lines(lines):
    # Lines inside an if (!rst_n) branch
    marked = set()
    depth = None
    for number, raw in enumerate(lines, start=1):
        text = code_part(raw)
        if depth is None:
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", text):
                depth = 0
                if re.search(r"\bbegin\b", text):
                    depth = 1
                elif ";" in text:
                    marked.add(number)
                    depth = None
                continue
        else:
            marked.add(number)
            depth += len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
            if depth <= 0:
                depth = None
    return marked


def pick_operator(seed, file_name, number, text, in_reset):
    # Start at a hashed place in the fixed list and take the first that applies
    digest = hashlib.sha256(f"{seed}:{file_name}:{number}".encode()).digest()
    start = digest[0] % len(OPERATORS)
    order = OPERATORS[start:] + OPERATORS[:start]
    if in_reset and "reset-stuck" in order:
        order = ("reset-stuck",) + tuple(name for name in order if name != "reset-stuck")
    for operator in order:
        new = mutate(text, operator, in_reset)
        if new is not None and new != text:
            return operator, new
    return None, None


def test_for(file_name, text):
    # A unit split over several files takes the rules of its top file
    unit = next((name for name in TESTS if file_name.startswith(name[:-len(".v")] + "_")), file_name)
    for pattern, test in TESTS.get(file_name, TESTS.get(unit, [])):
        if re.search(pattern, text, re.IGNORECASE):
            return test
    return DEFAULT_TEST


# Line context


def normalize(text):
    return " ".join(text.split())


def line_context(lines, number):
    # Hash each of the nearest code lines above and below, so a row whose text
    # occurs more than once in a file can still be found after the file changes
    def side(indices):
        picked = []
        for index in indices:
            text = normalize(lines[index])
            if text:
                picked.append(hashlib.sha256(text.encode()).hexdigest()[:4])
            if len(picked) == CONTEXT_LINES:
                break
        return ",".join(picked)

    return side(range(number - 2, -1, -1)) + ":" + side(range(number, len(lines)))


def context_score(first, second):
    # Neighbouring lines that two contexts share, position by position
    score = 0
    for side_first, side_second in zip(first.split(":"), second.split(":")):
        score += sum(a == b for a, b in zip(side_first.split(","), side_second.split(",")))
    return score


# Drawing


def random_source(seed, folder):
    # Fixed random bytes from the seed, so a draw can be repeated exactly
    path = Path(folder) / "random_source"
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuffle(items, count, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(items) + "\n")
        name = handle.name
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}", name],
        check=True,
        capture_output=True,
        text=True,
    )
    Path(name).unlink()
    return result.stdout.split()


def read_table(path):
    if not path.exists():
        return []
    rows = []
    for line in path.read_text().splitlines()[1:]:
        if line.strip():
            row = dict(zip(COLUMNS, line.split("\t")))
            row.setdefault("context", "-")
            rows.append(row)
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(str(row[column]) for column in COLUMNS) + "\n"
    path.write_text(text)


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="bollard-ssf-1")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--control", type=int, default=None, help="control lines among them, default half")
    parser.add_argument("--files", default=None, help="comma-separated RTL files to draw from, default all")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    existing = read_table(args.table)
    if existing and not args.add:
        say(f"{args.table} already holds {len(existing)} rows; rows are never redrawn, use --add to add more")
        return 1
    taken = {(row["file"], int(row["line"])) for row in existing}

    # Collect candidate lines of every unit
    candidates = {"control": [], "other": []}
    mutations = {}
    units = sorted(RTL_DIR.glob("*.v"))
    if args.files:
        wanted = set(args.files.split(","))
        units = [path for path in units if path.name in wanted]
    if not units:
        say(f"no RTL units in {RTL_DIR}")
        return 1
    drawn_before = max((int(row["id"][1:]) for row in existing), default=0)
    seed = args.seed if not existing else f"{args.seed}:{drawn_before}"
    for path in units:
        lines, kinds = classify(path)
        in_reset = reset_lines(lines)
        for number, kind in kinds.items():
            if (path.name, number) in taken:
                continue
            operator, new = pick_operator(seed, path.name, number, lines[number - 1], number in in_reset)
            if operator is None:
                continue
            key = f"{path.name}:{number}"
            candidates[kind].append(key)
            mutations[key] = (lines[number - 1], new, operator)
        say(f"{path.name}: {sum(1 for k in kinds if (path.name, k) not in taken)} code lines")
    say(f"{len(candidates['control'])} control and {len(candidates['other'])} other lines can mutate")

    # Draw half in control logic
    with tempfile.TemporaryDirectory() as folder:
        source = random_source(seed, folder)
        control_count = args.count // 2 if args.control is None else min(args.control, args.count)
        drawn = shuffle(candidates["control"], control_count, source)
        drawn += shuffle(candidates["other"], args.count - len(drawn), source)
    if len(drawn) < args.count:
        say(f"only {len(drawn)} lines could be drawn")
        return 1

    rows = list(existing)
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    for key in drawn:
        file_name, number = key.split(":")
        old, new, operator = mutations[key]
        row = {
            "id": f"M{next_id:02d}",
            "file": file_name,
            "line": number,
            "old": old,
            "new": new,
            "operator": operator,
            "test": test_for(file_name, old),
            "context": line_context((RTL_DIR / file_name).read_text().splitlines(), int(number)),
        }
        next_id += 1
        rows.append(row)
        kind = "control" if key in candidates["control"] else "other"
        say(f"{row['id']} {kind:7s} {file_name}:{number} {operator} -> {row['test']}")
    if "\t" in "".join(row["old"] + row["new"] for row in rows):
        say("a drawn line holds a tab and cannot go in the table")
        return 1
    if args.dry_run:
        say("dry run, table not written")
        return 0
    write_table(args.table, rows)
    say(f"wrote {len(rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
