"""Draws one-line RTL faults and appends them to the mutant table.

Lines are drawn with shuf from a random source made of a recorded seed. Half
of the rows come from control files and half from datapath files, and each
half is shared out over the units in proportion to their logic lines in it.
A line qualifies when it holds an operator that changes behaviour outside a
reset branch, a default at the head of a combinational block, a loop header,
a lint sink and a declaration. Each line's fault is then drawn with the same
source, first an operator of the fixed list among those that apply to the
line, then one of its sites. Rows already in the table
are kept, so a later draw only adds rows.
"""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent

HEADER = ("# Deliberate test bugs. Each row is one fault that dv/mutants/run.py applies to a copy "
          "of the RTL, never to the product, and runs against its test.\n")
FIELDS = ["id", "kind", "file", "line", "operator", "old", "new", "test", "status"]

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-ge", r"(?<![<=])<(?![<=])", ">="),
    ("ge-to-lt", r">=", "<"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
    # added for the second draw
    ("compare-off-by-one", None, None),
    ("mux-invert", None, None),
    ("state-target", None, None),
    ("drop-handshake", None, None),
]

BINARY = {"and-to-or", "or-to-and", "eq-to-ne", "ne-to-eq", "lt-to-ge", "ge-to-lt", "plus-to-minus",
          "minus-to-plus", "bitand-to-bitor", "bitor-to-bitand", "xor-to-xnor"}

# words of a signal name that mark a handshake or flow-control term
HANDSHAKE = {"valid", "ready", "gnt", "grant", "ack", "accept", "busy", "stall", "hold", "fire", "full",
             "empty", "room", "free", "pop", "push", "take", "go", "alloc", "kill"}

DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|function|task)\b")
STRUCTURE = re.compile(r"^\s*(module|endmodule|`|\)|\(|end\w*\b|begin\b|else\s*$|generate|default\b|for\s*\(|\.\w+\s*\()")
RESET = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
COMBINATIONAL = re.compile(r"\balways\s*@\s*(\*|\(\s*\*\s*\))")
CONSTANT_RHS = re.compile(r"^\s*[\w\[\]:+\-*. ]+?\s*<?=\s*(\{\s*[\w`()+\-* ]+\s*\{\s*)?[\d']+[bdh]?[\da-fA-FxzXZ_]*(\s*\}\s*\})?\s*;\s*$")
CONSTANT = re.compile(r"^(`?[A-Z][A-Z0-9_]*|\d+|\d*'s?[bdhBDH][\da-fA-FxzXZ_]+)$")
# lint sinks that gather unused bits
UNUSED = re.compile(r"^\s*(wire\s+(\[[^\]]*\]\s*)?|assign\s+)unused\w*\s*=")


def load_units(path):
    with open(path) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def is_logic(code):
    """A statement line that is not a declaration or structure."""
    declaration = DECLARATION.match(code)
    if declaration:
        return declaration.group(1) in ("wire", "reg") and bool(re.search(r"(?<![=!<>])=(?!=)", code))
    return bool(code.strip()) and not STRUCTURE.match(code) \
        and not re.match(r"^\s*(always|initial|case[zx]?\s*\(|end)", code.strip())


def excluded_lines(lines):
    """Numbers of lines inside reset branches and the defaults of combinational blocks."""
    excluded = set()
    reset_depth = 0
    reset_next = False
    comb_depth = 0
    comb_prelude = False
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        if reset_depth:
            excluded.add(number)
            for token in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
        elif reset_next:
            if code.strip():
                excluded.add(number)
                reset_next = False
        elif RESET.search(code):
            excluded.add(number)
            tail = code[RESET.search(code).end():]
            if re.search(r"\bbegin\b", tail):
                for token in re.findall(r"\b(begin|end)\b", tail):
                    reset_depth += 1 if token == "begin" else -1
                    if reset_depth == 0:
                        break
            elif not tail.strip():
                reset_next = True
        if COMBINATIONAL.search(code) and re.search(r"\bbegin\b", code):
            comb_depth = 1
            comb_prelude = True
            continue
        if comb_depth:
            if comb_prelude and comb_depth == 1:
                if re.match(r"^\s*(if|case[zx]?|for|unique|priority)\b", code):
                    comb_prelude = False
                elif CONSTANT_RHS.match(code):
                    excluded.add(number)
            comb_depth += opens - closes
            if comb_depth <= 0:
                comb_depth = 0
    return excluded


def region(code):
    """Start of the part of a statement that a fault may change."""
    declaration = DECLARATION.match(code)
    if declaration:
        equals = re.search(r"(?<![=!<>])=(?!=)", code)
        return equals.end() if equals else None
    if re.match(r"^\s*assign\b", code):
        equals = re.search(r"(?<![=!<>])=(?!=)", code)
        return equals.end() if equals else None
    return 0


def assignment_positions(code):
    """Positions of '<=' and '=' that assign rather than compare."""
    spots = set()
    depth = 0
    seen_assignment = False
    index = 0
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif code.startswith("<=", index) and not code.startswith("<<=", index - 1):
            if depth == 0 and not seen_assignment:
                spots.add(index)
                seen_assignment = True
            index += 2
            continue
        elif char == "=" and code[index - 1:index] not in ("=", "!", "<", ">") \
                and code[index + 1:index + 2] != "=":
            if depth == 0:
                spots.add(index)
                seen_assignment = True
        index += 1
    return spots


def neighbour_tokens(code, start, end):
    left = re.search(r"([\w`']+)\s*$", code[:start])
    right = re.match(r"\s*([\w`']+)", code[end:])
    return (left.group(1) if left else ""), (right.group(1) if right else "")


def constant_operands(code, start, end, loops):
    """Both operands are parameters, literals or loop indices, fixed at elaboration."""
    return all(CONSTANT.match(token) or token in loops for token in neighbour_tokens(code, start, end))


def loop_variables(lines):
    names = set()
    for text in lines:
        match = re.match(r"^\s*(integer|genvar)\s+([\w\s,]+);", text.split("//")[0])
        if match:
            names.update(name.strip() for name in match.group(2).split(","))
    return names


def condition_start(code, question, floor, assigns):
    """Start of the select expression ending at a '?'."""
    depth = 0
    index = question - 1
    while index >= floor:
        char = code[index]
        if index in assigns or index - 1 in assigns:
            return index + 1
        if char in ")]}":
            depth += 1
        elif char in "([{":
            if depth == 0:
                return index + 1
            depth -= 1
        elif depth == 0 and (char in ",?:;" or (char == "=" and code[index - 1:index] not in "=!<>"
                                                and code[index + 1:index + 2] != "=")):
            return index + 1
        index -= 1
    return floor


def wrapped(expression):
    """The expression is one parenthesized group."""
    if not expression.startswith("("):
        return False
    depth = 0
    for index, char in enumerate(expression):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth == 0:
            return index == len(expression) - 1
    return False


def operand_span(code, start, forward):
    """Span of one operand of '&&' next to start, with its '!' and index."""
    pattern = re.compile(r"\s*!?\s*[\w.]+(\s*\[[^\]]*\])*\s*")
    if forward:
        match = pattern.match(code, start)
        return (match.start(), match.end(), match.group().strip()) if match else None
    for begin in range(start - 1, -1, -1):
        match = pattern.fullmatch(code, begin, start)
        if match and (begin == 0 or not re.match(r"[\w.!\[\]]", code[begin - 1])):
            return begin, start, match.group().strip()
    return None


def handshake_name(operand):
    name = re.sub(r"\[.*", "", operand.lstrip("!").strip())
    return any(word in HANDSHAKE for word in name.split("_"))


def states_of(lines):
    """State encodings of the file, grouped by prefix, in declaration order."""
    groups = {}
    for text in lines:
        match = re.match(r"^\s*localparam\s*\[[^\]]*\]\s*([A-Z]+)_(\w+)\s*=", text)
        if match:
            groups.setdefault(match.group(1), []).append(f"{match.group(1)}_{match.group(2)}")
    return {prefix: names for prefix, names in groups.items() if len(names) > 1}


def sites(text, states, loops):
    """Every (operator, start, end, replacement) that applies to a line."""
    code = text.split("//")[0]
    floor = region(code)
    if floor is None or UNUSED.match(code):
        return []
    assigns = assignment_positions(code)
    found = []
    for name, pattern, replacement in OPERATORS:
        if pattern is None:
            continue
        for match in re.finditer(pattern, code):
            start, end = match.span()
            if start < floor:
                continue
            if name in ("lt-to-ge", "ge-to-lt") and (start in assigns or code[start - 1:start] in "<>"
                                                      or code[end:end + 1] in "<>"):
                continue
            if name in BINARY and constant_operands(code, start, end, loops):
                continue
            if name == "drop-not" and re.match(r"!\s*rst_ni", code[start:]):
                continue
            found.append((name, start, end, replacement))

    # compare off by one
    for match in re.finditer(r"(?<![<>=])(<=|>=|<|>)(?![<>=])", code):
        start, end = match.span()
        if start < floor or start in assigns or constant_operands(code, start, end, loops):
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        found.append(("compare-off-by-one", start, end, swap))

    # mux select inverted
    for match in re.finditer(r"\?", code):
        begin = condition_start(code, match.start(), floor, assigns)
        condition = code[begin:match.start()]
        if not condition.strip():
            continue
        lead = len(condition) - len(condition.lstrip())
        select = condition.strip()
        inverted = f"!{select}" if wrapped(select) else f"!({select})"
        found.append(("mux-invert", begin + lead, match.start(), inverted + " "))

    # state-transition target
    target = re.match(r"^\s*(?:if\s*\(.*\)\s*)?(\w*state\w*)\s*<?=", code)
    if target and states:
        for prefix, names in states.items():
            for match in re.finditer(rf"\b{prefix}_\w+\b", code[target.end():]):
                if match.group() not in names:
                    continue
                start, end = target.end() + match.start(), target.end() + match.end()
                successor = names[(names.index(match.group()) + 1) % len(names)]
                found.append(("state-target", start, end, successor))

    # handshake term dropped
    for match in re.finditer(r"&&", code):
        if match.start() < floor:
            continue
        after = operand_span(code, match.end(), True)
        before = operand_span(code, match.start(), False)
        if after and handshake_name(after[2]) and code[after[1]:after[1] + 1] not in "?:" \
                and not re.match(r"\s*(==|!=|<|>)", code[after[1]:]):
            found.append(("drop-handshake", match.start(), after[1], " "))
        elif before and before[0] >= floor and handshake_name(before[2]) \
                and not re.search(r"(==|!=|<|>|[-+*/|&^?:])\s*$", code[:before[0]]):
            found.append(("drop-handshake", before[0], match.end(), " "))
    return found


def candidate_lines(path):
    lines = path.read_text().splitlines()
    skip = excluded_lines(lines)
    states = states_of(lines)
    loops = loop_variables(lines)
    places = []
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        if number in skip or not is_logic(code):
            continue
        if sites(text, states, loops):
            places.append(f"{path}:{number}")
    return places


def logic_lines(path):
    return sum(1 for text in path.read_text().splitlines() if is_logic(text.split("//")[0]))


def shuffled(items, seed):
    """Items in the order of shuf, whose random source repeats a digest of the seed.

    The digest spreads every character of the seed over the first bytes, which
    are all that shuf reads for a short list.
    """
    digest = hashlib.sha256(seed.encode()).hexdigest()
    proc = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0") -', digest],
        input="\n".join(items).encode(),
        capture_output=True,
        check=True,
    )
    return proc.stdout.decode().split("\n")[:len(items)]


def mutate(text, lines, seed):
    """One site of the line, drawn with the seed."""
    code, sep, comment = text.partition("//")
    options = sites(text, states_of(lines), loop_variables(lines))
    if not options:
        return None, None
    kinds = [name for name, _, _ in OPERATORS if any(option[0] == name for option in options)]
    kind = shuffled(kinds, f"{seed}-operator")[0]
    options = [option for option in options if option[0] == kind]
    pick = options[int(shuffled([str(index) for index in range(len(options))], f"{seed}-site")[0])]
    name, start, end, replacement = pick
    new = code[:start] + replacement + code[end:]
    if name == "drop-handshake":
        new = re.sub(r"\(\s+", "(", re.sub(r"\s+\)", ")", re.sub(r"  +", " ", new.strip())))
    return name, new + sep + comment


def quotas(units, kind, count):
    """Rows of one pool per unit: one each, then by largest remainder over logic lines."""
    weights = {}
    for unit in units:
        if unit["kind"] == kind:
            weights[unit["unit"]] = weights.get(unit["unit"], 0) + logic_lines(pathlib.Path(unit["file"]))
    total = sum(weights.values())
    exact = {name: count * weight / total for name, weight in weights.items()}
    share = {name: int(value) for name, value in exact.items()}
    for name in sorted(exact, key=lambda n: (exact[n], n)):
        if share[name] == 0 and sum(share.values()) < count:
            share[name] = 1
            exact[name] = 1.0
    for name in sorted(exact, key=lambda n: (share[n] - exact[n], n))[:count - sum(share.values())]:
        share[name] += 1
    return share, weights


def read_table(table):
    if not table.exists():
        return []
    with table.open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default=str(HERE / "units.tsv"))
    parser.add_argument("--count", type=int, required=True, help="rows to add, half in each pool")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--dry-run", action="store_true", help="print the shares and candidates only")
    args = parser.parse_args()
    if args.count % 2:
        print("the count must be even, half control and half datapath", file=sys.stderr)
        return 1

    table = pathlib.Path(args.table)
    rows = read_table(table)
    units = load_units(args.units)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    for kind in ("control", "datapath"):
        share, weights = quotas(units, kind, args.count // 2)
        for unit_name in sorted(share):
            files = [u for u in units if u["kind"] == kind and u["unit"] == unit_name]
            pool = [c for u in files for c in candidate_lines(pathlib.Path(u["file"]))]
            print(f"{kind:8} {unit_name:7} {weights[unit_name]:5} logic lines "
                  f"{len(pool):5} candidates {share[unit_name]:3} rows")
            if args.dry_run:
                continue
            added = 0
            for place in shuffled(pool, f"{args.seed}-{kind}-{unit_name}"):
                if added == share[unit_name]:
                    break
                file_name, line = place.rsplit(":", 1)
                if (file_name, line) in taken:
                    continue
                lines = pathlib.Path(file_name).read_text().splitlines()
                old = lines[int(line) - 1]
                operator, new = mutate(old, lines, f"{args.seed}-{place}")
                test = next(u["test"] for u in files if u["file"] == file_name)
                rows.append({
                    "id": f"M{next_id:02d}", "kind": kind, "file": file_name, "line": line,
                    "operator": operator, "old": old.strip(), "new": new.strip(), "test": test,
                    "status": "new",
                })
                taken.add((file_name, line))
                next_id += 1
                added += 1
            if added < share[unit_name]:
                print(f"only {added} lines for {unit_name} in the {kind} pool", file=sys.stderr)
                return 1

    if args.dry_run:
        return 0
    with table.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", extrasaction="ignore",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
