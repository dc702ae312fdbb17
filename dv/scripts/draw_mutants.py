#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and append them to the mutant table."""

import argparse
import hashlib
import re
import shlex
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test", "status"]

# Fixed operator list, in the order in which a line's choices are listed
OPERATORS = [
    "eq_ne",        # == <-> !=
    "relation",     # < <-> >=, > <-> <=
    "add_sub",      # + <-> -
    "and_or",       # & <-> |
    "land_lor",     # && <-> ||
    "drop_not",     # ~ or ! removed
    "const_0_1",    # constant 0 <-> 1
    "index_off",    # bit index off by one
    "cond_true",    # if condition forced true
    "cond_false",   # if condition forced false
]

# Left-hand names that make a statement control logic
CONTROL_WORDS = {
    "state", "seq", "valid", "ready", "en", "enable", "count", "cnt", "credit", "busy",
    "done", "req", "ack", "go", "take", "pop", "push", "start", "stop", "stopping", "abort",
    "end", "flush", "run", "gnt", "grant", "last", "full", "empty", "wait", "pend", "idle",
    "fire", "hit", "due", "live", "exit", "admit", "drop", "leave", "enter", "active",
    "timeout", "expired", "park", "need", "missing", "first", "phase", "remain", "left",
    "held", "fill", "wrck", "shiftwr", "capturewr", "updatewr", "selectwir", "wrstn",
    "isolated", "quiesce", "isolate", "release", "missed", "dispatch", "clear", "load",
    "step", "issue", "advance", "owned", "closed", "allow", "room", "entry", "armed",
    "open", "raise", "close", "window", "timer", "finish", "head", "sample", "high",
    "update", "free",
}

DECL_WORDS = {
    "input", "output", "inout", "logic", "wire", "reg", "bit", "byte", "int", "integer",
    "shortint", "longint", "localparam", "parameter", "genvar", "typedef", "import",
    "string", "real", "var", "automatic",
}

SKIP_DEFINES = {"FORMAL", "SGI_ASSERTIONS_ON"}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+ | '[01xXzZ] | \d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$`][A-Za-z0-9_$]*)
  | (?P<op><<<|>>>|===|!==|==\?|!=\?|\|->|\|=>|<<=|>>=|<=|>=|==|!=|&&|\|\||<<|>>|->|::|\+:|-:
        |\+\+|--|\*\*|\+=|-=|\|=|&=|\^=|~&|~\||~\^|\^~|.)
""", re.VERBOSE)


class Tok:
    def __init__(self, kind, text, line, col):
        self.kind = kind
        self.text = text
        self.line = line
        self.col = col


def strip_comments(text):
    """Blank out comments, keeping every offset and line break."""
    out = []
    index = 0
    while index < len(text):
        if text.startswith("//", index):
            end = text.find("\n", index)
            end = len(text) if end < 0 else end
            out.append(" " * (end - index))
            index = end
        elif text.startswith("/*", index):
            end = text.find("*/", index + 2)
            end = len(text) if end < 0 else end + 2
            out.append("".join(c if c == "\n" else " " for c in text[index:end]))
            index = end
        elif text[index] == '"':
            match = re.match(r'"(?:[^"\\\n]|\\.)*"', text[index:])
            length = len(match.group(0)) if match else 1
            out.append(text[index:index + length])
            index += length
        else:
            out.append(text[index])
            index += 1
    return "".join(out)


def tokenize(text):
    tokens = []
    for number, line in enumerate(text.split("\n"), 1):
        stripped = line.lstrip()

        # Keep preprocessor lines as one token each
        if stripped.startswith("`") and re.match(r"`(ifdef|ifndef|else|elsif|endif|include|define|undef|timescale)\b", stripped):
            tokens.append(Tok("pre", stripped.strip(), number, len(line) - len(stripped)))
            continue
        position = 0
        while position < len(line):
            match = TOKEN.match(line, position)
            kind = match.lastgroup
            if kind != "space":
                tokens.append(Tok(kind, match.group(0), number, position))
            position = match.end()
    return tokens


def drop_skipped(tokens):
    """Remove formal-only and assertion-only regions and preprocessor lines."""
    kept = []
    stack = []
    for tok in tokens:
        if tok.kind != "pre":
            if not any(stack):
                kept.append(tok)
            continue
        words = tok.text.split()
        if words[0] in ("`ifdef", "`ifndef"):
            name = words[1] if len(words) > 1 else ""
            stack.append(words[0] == "`ifdef" and name in SKIP_DEFINES)
        elif words[0] in ("`else", "`elsif") and stack:
            stack[-1] = False
        elif words[0] == "`endif" and stack:
            stack.pop()
    return kept


def matching(tokens, index, open_text, close_text):
    """Index of the token that closes the bracket at index."""
    depth = 0
    for position in range(index, len(tokens)):
        if tokens[position].text == open_text:
            depth += 1
        elif tokens[position].text == close_text:
            depth -= 1
            if depth == 0:
                return position
    return len(tokens) - 1


def skip_to_semicolon(tokens, index):
    depth = 0
    while index < len(tokens):
        text = tokens[index].text
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif text == ";" and depth <= 0:
            return index + 1
        index += 1
    return index


def find_assignment(tokens, start, stop):
    depth = 0
    for position in range(start, stop):
        text = tokens[position].text
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and text in ("=", "<=", "|=", "&=", "^=", "+=", "-="):
            return position
    return -1


def base_name(tokens):
    for tok in tokens:
        if tok.kind == "ident" and not tok.text.startswith("`"):
            return tok.text
    return ""


def is_control_name(name):
    words = name.lower().split("_")
    if words and words[-1] in ("q", "d", "o", "i", "n", "ni"):
        words = words[:-1]
    return any(word in CONTROL_WORDS or word.endswith(("valid", "ready", "last", "count", "state"))
               for word in words)


def regions(tokens):
    """Yield (kind, lhs name, tokens) for every mutable expression of a file."""
    found = []
    index = 0
    in_proc = 0          # depth of begin/end inside always blocks and functions
    proc_pending = False
    case_depth = 0
    while index < len(tokens):
        tok = tokens[index]
        text = tok.text

        # Macro calls such as assertions
        if tok.kind == "ident" and text.startswith("`"):
            if index + 1 < len(tokens) and tokens[index + 1].text == "(":
                index = matching(tokens, index + 1, "(", ")") + 1
            else:
                index += 1
            continue

        if text in ("module", "interface", "package"):
            # Skip the header up to its closing semicolon
            index = skip_to_semicolon(tokens, index)
            continue
        if text in ("endmodule", "endinterface", "endpackage", "endgenerate", "generate", "else",
                    "unique", "unique0", "priority", "endcase", "endfunction"):
            if text == "endcase":
                case_depth -= 1
            if text == "endfunction":
                in_proc = 0
            index += 1
            continue
        if text == "function":
            index = skip_to_semicolon(tokens, index)
            in_proc = 1
            continue
        if text in DECL_WORDS or text in ("assert", "assume", "cover"):
            if text == "typedef":
                # Skip struct and enum bodies
                stop = index
                depth = 0
                while stop < len(tokens):
                    if tokens[stop].text == "{":
                        depth += 1
                    elif tokens[stop].text == "}":
                        depth -= 1
                    elif tokens[stop].text == ";" and depth == 0:
                        break
                    stop += 1
                index = stop + 1
            else:
                index = skip_to_semicolon(tokens, index)
            continue
        if text in ("always_ff", "always_comb", "always_latch", "always", "initial", "final"):
            if text == "initial" or text == "final":
                # Elaboration-time or test code: not taped out
                index += 1
                if index < len(tokens) and tokens[index].text == "begin":
                    depth = 0
                    while index < len(tokens):
                        if tokens[index].text == "begin":
                            depth += 1
                        elif tokens[index].text == "end":
                            depth -= 1
                            if depth == 0:
                                break
                        index += 1
                    index += 1
                else:
                    index = skip_to_semicolon(tokens, index)
                continue
            index += 1
            if index < len(tokens) and tokens[index].text == "@":
                index += 1
                if tokens[index].text == "(":
                    index = matching(tokens, index, "(", ")") + 1
                else:
                    index += 1
            proc_pending = True
            continue
        if text == "begin":
            if proc_pending:
                in_proc = 1
                proc_pending = False
            elif in_proc:
                in_proc += 1
            index += 1
            if index < len(tokens) and tokens[index].text == ":":
                index += 2
            continue
        if text == "end":
            if in_proc:
                in_proc -= 1
            index += 1
            if index < len(tokens) and tokens[index].text == ":":
                index += 2
            continue
        if text == "for":
            # Loop headers are not mutated
            index = matching(tokens, index + 1, "(", ")") + 1
            continue
        if text in ("if", "case", "casez", "casex"):
            close = matching(tokens, index + 1, "(", ")")
            procedural = in_proc or proc_pending
            reset = [t.text for t in tokens[index + 2:close]] == ["!", "rst_ni"]
            if procedural and reset:
                # Skip the reset branch: reset values are not candidates
                index = close + 1
                if index < len(tokens) and tokens[index].text == "begin":
                    index = matching(tokens, index, "begin", "end") + 1
                else:
                    index = skip_to_semicolon(tokens, index)
                continue
            if procedural:
                found.append(("cond" if text == "if" else "case", "", tokens[index + 2:close]))
            if text.startswith("case"):
                case_depth += 1
                if close + 1 < len(tokens) and tokens[close + 1].text == "inside":
                    close += 1
            index = close + 1
            continue
        if text == "assign":
            stop = skip_to_semicolon(tokens, index)
            equal = find_assignment(tokens, index + 1, stop)
            if equal > 0:
                found.append(("assign", base_name(tokens[index + 1:equal]), tokens[equal + 1:stop - 1]))
            index = stop
            continue
        if text == "return":
            stop = skip_to_semicolon(tokens, index)
            found.append(("assign", "return", tokens[index + 1:stop - 1]))
            index = stop
            continue
        if text == ";" or text.startswith("$"):
            index = skip_to_semicolon(tokens, index) if text.startswith("$") else index + 1
            continue

        stop = skip_to_semicolon(tokens, index)

        # Case item labels in front of a statement
        if case_depth and (in_proc or proc_pending):
            depth = 0
            for position in range(index, stop):
                item = tokens[position].text
                if item in ("(", "[", "{"):
                    depth += 1
                elif item in (")", "]", "}"):
                    depth -= 1
                elif depth == 0 and item in ("=", "<=", "?"):
                    break
                elif depth == 0 and item == ":":
                    index = position + 1
                    break
            if index < len(tokens) and tokens[index].text in ("begin", "if", "case", "unique", "priority"):
                continue
            stop = skip_to_semicolon(tokens, index)

        if in_proc or proc_pending:
            equal = find_assignment(tokens, index, stop)
            if equal > 0:
                found.append(("assign", base_name(tokens[index:equal]), tokens[equal + 1:stop - 1]))
            proc_pending = False
        # Instances, declarations by type name and anything else are skipped
        index = stop
    return found


def number_value(text):
    match = re.fullmatch(r"(\d*)\s*'[sS]?([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if not match:
        return None
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()]
    return match.group(1), match.group(2), int(match.group(3).replace("_", ""), radix)


def choices(kind, toks):
    """Every (operator, first token, last token, replacement) for one line's tokens."""
    options = []
    depth_square = 0
    previous = None

    # Mark the tokens of cast sizes such as (W + 1)'(x), which are not mutated
    in_cast = set()
    for position, tok in enumerate(toks):
        if tok.text == "'" and position > 0 and toks[position - 1].text == ")":
            depth = 0
            for back in range(position - 1, -1, -1):
                if toks[back].text == ")":
                    depth += 1
                elif toks[back].text == "(":
                    depth -= 1
                    if depth == 0:
                        in_cast.update(range(back, position))
                        break
    for position, tok in enumerate(toks):
        if position in in_cast:
            previous = tok
            continue
        text = tok.text
        if text == "[":
            depth_square += 1
        elif text == "]":
            depth_square -= 1
        operand_before = previous is not None and (
            previous.kind in ("ident", "number") or previous.text in (")", "]", "}"))
        if text in ("==", "!="):
            options.append(("eq_ne", position, position, "!=" if text == "==" else "=="))
        elif text in ("<", ">=", ">", "<="):
            swap = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}
            options.append(("relation", position, position, swap[text]))
        elif text in ("+", "-") and operand_before and depth_square == 0:
            options.append(("add_sub", position, position, "-" if text == "+" else "+"))
        elif text in ("&", "|"):
            options.append(("and_or", position, position, "|" if text == "&" else "&"))
        elif text in ("&&", "||"):
            options.append(("land_lor", position, position, "||" if text == "&&" else "&&"))
        elif text in ("~", "!"):
            options.append(("drop_not", position, position, ""))
        elif tok.kind == "number" and depth_square == 0:
            if text in ("'0", "'1"):
                options.append(("const_0_1", position, position, "'1" if text == "'0" else "'0"))
            elif text in ("0", "1"):
                options.append(("const_0_1", position, position, "1" if text == "0" else "0"))
            else:
                value = number_value(text)
                if value and value[2] in (0, 1):
                    size, base, number = value
                    options.append(("const_0_1", position, position, f"{size}'{base}{1 - number}"))
        elif text == "[" and operand_before:
            close = position
            depth = 0
            for search in range(position, len(toks)):
                if toks[search].text == "[":
                    depth += 1
                elif toks[search].text == "]":
                    depth -= 1
                    if depth == 0:
                        close = search
                        break
            inner = [t.text for t in toks[position + 1:close]]
            if close > position + 1 and not any(t in (":", "+:", "-:") for t in inner):
                if len(inner) == 1 and inner[0].isdigit():
                    value = int(inner[0])
                    options.append(("index_off", position + 1, close - 1, str(value - 1 if value > 0 else 1)))
                else:
                    options.append(("index_off", position + 1, close - 1, "(" + " ".join(inner) + ") - 1"))
        previous = tok
    if kind == "cond" and toks:
        options.append(("cond_true", 0, len(toks) - 1, "1'b1"))
        options.append(("cond_false", 0, len(toks) - 1, "1'b0"))
    return options


def candidates(path):
    text = Path(path).read_text()
    lines = text.split("\n")
    tokens = drop_skipped(tokenize(strip_comments(text)))
    per_line = {}
    for kind, lhs, toks in regions(tokens):
        control = kind in ("cond", "case") or is_control_name(lhs)
        by_line = {}
        for tok in toks:
            by_line.setdefault(tok.line, []).append(tok)
        for number, line_toks in by_line.items():
            # A forced condition needs the whole condition on this line
            line_kind = kind if (kind == "cond" and len(by_line) == 1) else "expr"
            options = choices(line_kind, line_toks)
            if not options:
                continue
            entry = per_line.setdefault(number, {"control": False, "options": []})
            entry["control"] |= control
            entry["options"] += [(op, line_toks, first, last, new) for op, first, last, new in options]
    result = []
    for number, entry in sorted(per_line.items()):
        source = lines[number - 1]
        if "\t" in source:
            continue
        result.append((number, "control" if entry["control"] else "data", entry["options"]))
    return result, lines


def apply_option(source, option):
    op, line_toks, first, last, new = option
    start = line_toks[first].col
    end = line_toks[last].col + len(line_toks[last].text)
    return source[:start] + new + source[end:]


def allocate(counts, total):
    """Largest-remainder shares of total in proportion to counts."""
    whole = sum(counts.values())
    if whole == 0 or total == 0:
        return {key: 0 for key in counts}
    exact = {key: total * value / whole for key, value in counts.items()}
    share = {key: int(value) for key, value in exact.items()}
    order = sorted(counts, key=lambda key: (-(exact[key] - share[key]), key))
    for key in order[:total - sum(share.values())]:
        share[key] += 1
    return share


def filelist_files(path, seen=None):
    """Every source file named by a file list, following -F and -f."""
    seen = seen if seen is not None else set()
    files = set()
    path = Path(path)
    if not path.is_file() or path.resolve() in seen:
        return files
    seen.add(path.resolve())
    words = shlex.split(path.read_text(), comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-F", "-f") and index + 1 < len(words):
            nested = Path(words[index + 1])
            nested = nested if nested.is_absolute() else (path.parent / nested if word == "-F" else nested)
            files |= filelist_files(nested, seen)
            index += 2
            continue
        if not word.startswith(("-", "+")):
            files.add((path.parent / word).resolve())
        index += 1
    return files


def read_test_list(path):
    tests = []
    for line in Path(path).read_text().splitlines():
        words = shlex.split(line, comments=True)
        if len(words) >= 4:
            tests.append({"name": words[0], "top": words[1], "filelist": words[2]})
    return tests


def own_test(rtl_file, tests):
    """The broadest test of a unit: its own testbench, random, full build, first listed."""
    unit = Path(rtl_file).stem
    target = Path(rtl_file).resolve()
    ranked = []
    for order, test in enumerate(tests):
        if target not in filelist_files(test["filelist"]):
            continue
        name = test["name"]
        ranked.append((
            test["top"] != "tb_" + unit,
            not test["filelist"].startswith("dv/unit/"),
            "random" not in name,
            "small" in name,
            bool(re.search(r"_s\d+$", name)),
            order,
            name,
        ))
    return min(ranked)[-1] if ranked else None


def read_table(path):
    rows = []
    if not Path(path).exists():
        return rows
    for line in Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+", help="RTL files (units) to draw from")
    parser.add_argument("--count", type=int, required=True, help="mutants to draw")
    parser.add_argument("--seed", required=True, help="seed of the shuf random source")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=TEST, the test for a unit whose own test cannot be found")
    parser.add_argument("--out", default="build/mutants/draw")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    existing = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in existing}
    tests = read_test_list(args.list)
    overrides = dict(item.split("=", 1) for item in args.test)

    # List candidate lines by unit and class
    print(f"draw: scanning {len(args.files)} files", flush=True)
    pool = {}
    sources = {}
    for path in args.files:
        found, lines = candidates(path)
        sources[path] = lines
        for number, klass, options in found:
            if (path, str(number)) not in taken:
                pool[(path, number)] = (klass, options)
    control = {path: 0 for path in args.files}
    data = {path: 0 for path in args.files}
    for (path, _), (klass, _) in pool.items():
        (control if klass == "control" else data)[path] += 1
    for path in args.files:
        print(f"draw: {path}: {control[path]} control and {data[path]} data lines", flush=True)

    # Split the count in half by class, each half in proportion to the units' lines
    control_share = allocate(control, args.count // 2)
    data_share = allocate(data, args.count - args.count // 2)

    # Shuffle every candidate once with a seeded random source
    listing = out / "candidates.txt"
    listing.write_text("".join(f"{path}:{number}\n" for path, number in sorted(pool)))
    digest = hashlib.sha256(listing.read_bytes()).hexdigest()
    command = (f"shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:{args.seed} -nosalt "
               f"< /dev/zero 2> /dev/null) {listing}")
    print(f"draw: {command}", flush=True)
    shuffled = subprocess.run(["bash", "-c", command], check=True, capture_output=True,
                              text=True).stdout.split()
    if len(shuffled) != len(pool):
        print("draw: shuf returned a different number of lines", file=sys.stderr)
        return 1

    # Take lines in shuffled order until each unit's class share is full
    picked = []
    for entry in shuffled:
        path, number = entry.rsplit(":", 1)
        klass, options = pool[(path, int(number))]
        shares = control_share if klass == "control" else data_share
        if shares[path] > 0:
            shares[path] -= 1
            picked.append((path, int(number), klass, options))
    missing = sum(control_share.values()) + sum(data_share.values())
    if missing:
        print(f"draw: {missing} shares could not be filled", file=sys.stderr)
        return 1

    # Pick each line's fault from its operator choices by a hash of seed and place
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    rows = []
    for path, number, klass, options in picked:
        options = sorted(options, key=lambda item: (OPERATORS.index(item[0]), item[1][item[2]].col))
        key = hashlib.sha256(f"{args.seed}:{path}:{number}".encode()).digest()
        option = options[int.from_bytes(key[:4], "big") % len(options)]
        source = sources[path][number - 1]
        unit = Path(path).stem
        test = overrides.get(unit) or own_test(path, tests)
        if not test:
            print(f"draw: no test found for {unit}; name one with --test {unit}=TEST", file=sys.stderr)
            return 1
        rows.append([f"M{next_id:03d}", unit, path, str(number), source.strip(),
                     apply_option(source, option).strip(), klass, option[0], test, "active"])
        next_id += 1

    # Append to the table, never touching earlier rows
    table = Path(args.table)
    table.parent.mkdir(parents=True, exist_ok=True)
    header = []
    if not existing and not table.exists():
        header = [
            "# Mutant table: deliberate test bugs, each applied to a copy of rtl/ by",
            "# dv/scripts/run_mutants.py and never built into the product. Rows are only",
            "# appended, by dv/scripts/draw_mutants.py. Columns: id, unit, file, line, old text,",
            "# new text, class (control or data), operator, test that must catch it, and status",
            "# (active, or 'waived: reason', or 'equivalent: reason').",
            "\t".join(COLUMNS),
        ]
    draw = [
        f"# Draw of {args.count} from {len(pool)} candidate lines (sha256 {digest[:16]} of",
        f"# {listing.name}), seed {args.seed}: {' '.join(['dv/scripts/draw_mutants.py', '--count', str(args.count), '--seed', args.seed] + args.files)}",
        f"# shuf: {command.replace(str(listing), listing.name)}",
    ]
    with table.open("a") as handle:
        for line in header + draw:
            handle.write(line + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    for row in rows:
        print(f"draw: {row[0]} {row[2]}:{row[3]} {row[6]} {row[7]} -> {row[8]}", flush=True)
    print(f"draw: appended {len(rows)} rows to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
