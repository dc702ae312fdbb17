#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and append them to the mutant table."""

import argparse
import collections
import difflib
import hashlib
import re
import shlex
import subprocess
import sys
from pathlib import Path

HEADER = ["# Mutant table: deliberate test bugs, each applied to a copy of rtl/ by",
          "# dv/scripts/run_mutants.py and never built into the product. Rows are only",
          "# appended, by dv/scripts/draw_mutants.py. Columns: id, unit, file, line, old text,",
          "# new text, class (control or data), operator, test that must catch it, and status",
          "# (active, or 'waived: reason', or 'equivalent: reason')."]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test", "status"]
OPERATORS = ["eq_ne", "relation", "add_sub", "and_or", "land_lor", "drop_not", "const_0_1",
             "index_off", "cond_true", "cond_false", "select_0_1"]
SWAPS = {"==": ("eq_ne", "!="), "!=": ("eq_ne", "=="), "<": ("relation", ">="),
         ">=": ("relation", "<"), ">": ("relation", "<="), "<=": ("relation", ">"),
         "&": ("and_or", "|"), "|": ("and_or", "&"), "&&": ("land_lor", "||"),
         "||": ("land_lor", "&&"), "~": ("drop_not", ""), "!": ("drop_not", "")}

# Words of an assigned name that make its statement control logic
CONTROL_WORDS = set("""
    state seq valid ready en enable count cnt credit busy done req ack go take pop push start
    stop stopping abort end flush run gnt grant last full empty wait pend idle fire hit due live
    exit admit drop leave enter active timeout expired park need missing first phase remain left
    held fill wrck shiftwr capturewr updatewr selectwir wrstn isolated quiesce isolate release
    missed dispatch clear load step issue advance owned closed allow room entry armed open raise
    close window timer finish head sample high update free""".split())
SKIP_WORDS = set("""
    input output inout logic wire reg bit byte int integer shortint longint localparam parameter
    genvar typedef import string real var automatic assert assume cover module interface package
    function""".split())
PASS_WORDS = set("""
    endmodule endinterface endpackage endgenerate generate else unique unique0 priority endcase
    endfunction""".split())
SKIP_DEFINES = {"FORMAL", "SGI_ASSERTIONS_ON"}
DIRECTIVE = re.compile(r"`(ifdef|ifndef|else|elsif|endif|include|define|undef|timescale)\b")
COMMENT = re.compile(r'"(?:[^"\\\n]|\\.)*"|//[^\n]*|/\*[\s\S]*?(?:\*/|\Z)')
SIZED = re.compile(r"(\d*)\s*'[sS]?([bBoOdDhH])\s*([0-9a-fA-F_]+)")
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+ | '[01xXzZ] | \d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$`][A-Za-z0-9_$]*)
  | (?P<op><<<|>>>|===|!==|==\?|!=\?|\|->|\|=>|<<=|>>=|<=|>=|==|!=|&&|\|\||<<|>>|->|::|\+:|-:
        |\+\+|--|\*\*|\+=|-=|\|=|&=|\^=|~&|~\||~\^|\^~|.)
""", re.VERBOSE)
Tok = collections.namedtuple("Tok", "kind text line col")


def tokenize(text):
    """Tokens without comments, directives, and FORMAL or assertion-only regions."""
    text = COMMENT.sub(lambda m: m[0] if m[0][0] == '"' else re.sub(r"[^\n]", " ", m[0]), text)
    tokens, skipping = [], []
    for number, line in enumerate(text.split("\n"), 1):
        words = line.split()
        if words and DIRECTIVE.match(words[0]):
            if words[0] in ("`ifdef", "`ifndef"):
                skipping.append(words[0] == "`ifdef" and len(words) > 1 and words[1] in SKIP_DEFINES)
            elif words[0] in ("`else", "`elsif", "`endif") and skipping:
                skipping[-1:] = [False] if words[0] != "`endif" else []
        elif not any(skipping):
            tokens += [Tok(match.lastgroup, match[0], number, match.start())
                       for match in TOKEN.finditer(line) if match.lastgroup != "space"]
    return tokens


def matching(texts, at, pair=("(", ")"), default=None):
    """Index of the token that closes the bracket at index at."""
    depth = 0
    for position in range(at, len(texts)):
        depth += (texts[position] == pair[0]) - (texts[position] == pair[1])
        if depth == 0 and texts[position] == pair[1]:
            return position
    return default


def first_at(texts, start, wanted, stop=None, default=-1):
    """Index of the first token of wanted outside brackets."""
    depth = 0
    for position in range(start, len(texts) if stop is None else stop):
        if depth == 0 and texts[position] in wanted:
            return position
        depth += (texts[position] in ("(", "[", "{")) - (texts[position] in (")", "]", "}"))
    return default


def regions(tokens):
    """Every mutable expression of a file as (kind, assigned name, tokens)."""
    texts = [tok.text for tok in tokens] + [""]
    last = len(tokens) - 1
    close = lambda at, pair=("(", ")"): matching(texts, at, pair, default=last)
    statement = lambda at: first_at(texts, at, (";",), default=last) + 1
    block = lambda at: close(at, ("begin", "end")) + 1 if texts[at] == "begin" else statement(at)
    found, index, depth, pending, cases = [], 0, 0, False, 0

    def assignment(start, stop):
        equal = first_at(texts, start, ("=", "<=", "|=", "&=", "^=", "+=", "-="), stop)
        if equal > 0:
            name = next((tok.text for tok in tokens[start:equal]
                         if tok.kind == "ident" and not tok.text.startswith("`")), "")
            found.append(("assign", name, tokens[equal + 1:stop - 1]))

    while index < len(tokens):
        text, after, procedural = texts[index], texts[index + 1], depth or pending
        if text == "for" or (tokens[index].kind == "ident" and text.startswith("`")):
            index = close(index + 1) + 1 if after == "(" else index + 1
        elif text in SKIP_WORDS:
            depth = 1 if text == "function" else depth
            index = statement(index)
        elif text in PASS_WORDS:
            cases -= text == "endcase"
            depth = 0 if text == "endfunction" else depth
            index += 1
        elif text in ("initial", "final"):
            index = block(index + 1)
        elif text in ("always_ff", "always_comb", "always_latch", "always"):
            index += 2 if after == "@" else 1
            if after == "@":
                index = close(index) + 1 if texts[index] == "(" else index + 1
            pending = True
        elif text in ("begin", "end"):
            if text == "begin" and pending:
                depth, pending = 1, False
            elif depth:
                depth += 1 if text == "begin" else -1
            index += 3 if after == ":" else 1
        elif text in ("if", "case", "casez", "casex"):
            stop = close(index + 1)
            if procedural and texts[index + 2:stop] == ["!", "rst_ni"]:
                index = block(stop + 1)
                continue
            if procedural:
                found.append(("cond" if text == "if" else "case", "", tokens[index + 2:stop]))
            if text != "if":
                cases += 1
                stop += texts[stop + 1] == "inside"
            index = stop + 1
        elif text in ("assign", "return", ";") or text.startswith("$"):
            stop = index + 1 if text == ";" else statement(index)
            if text == "assign":
                assignment(index + 1, stop)
            elif text == "return":
                found.append(("assign", "return", tokens[index + 1:stop - 1]))
            index = stop
        else:
            # Step over the label of a case item
            if cases and procedural:
                label = first_at(texts, index, ("=", "<=", "?", ":"), statement(index))
                index = label + 1 if label >= 0 and texts[label] == ":" else index
                if texts[index] in ("begin", "if", "case", "unique", "priority"):
                    continue
            stop = statement(index)
            if procedural:
                assignment(index, stop)
                pending = False
            index = stop
    return found


def choices(kind, toks):
    """Every (operator, first token, last token, new text) of one line's tokens."""
    texts = [tok.text for tok in toks]
    cast = set()
    for position, text in enumerate(texts):
        close = matching(texts, position) if text == "(" else None
        if close is not None and texts[close + 1:close + 2] == ["'"]:
            cast |= set(range(position, close + 1))
    options, square = [], 0
    for position, (kind_of, text, _, _) in enumerate(toks):
        if position in cast:
            continue
        square += (text == "[") - (text == "]")
        operand = position > 0 and (toks[position - 1].kind in ("ident", "number")
                                    or texts[position - 1] in (")", "]", "}"))
        new = None
        if text in SWAPS:
            operator, new = SWAPS[text]
        elif text in ("+", "-") and operand and square == 0:
            new, operator = "-+"[text == "-"], "add_sub"
        elif kind_of == "number" and square == 0:
            new, operator = {"'0": "'1", "'1": "'0", "0": "1", "1": "0"}.get(text), "const_0_1"
            sized = SIZED.fullmatch(text)
            if sized and new is None:
                value = int(sized[3].replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[sized[2].lower()])
                new = f"{sized[1]}'{sized[2]}{1 - value}" if value in (0, 1) else None
        elif text == "[" and operand:
            inner = texts[position + 1:matching(texts, position, ("[", "]"), default=position)]
            if inner and not {":", "+:", "-:"} & set(inner):
                value = int(inner[0]) if len(inner) == 1 and inner[0].isdigit() else None
                new_index = f"({' '.join(inner)}) - 1" if value is None else str(value - 1 if value else 1)
                options.append(("index_off", position + 1, position + len(inner), new_index))
        if new is not None:
            options.append((operator, position, position, new))
    if kind == "cond" and toks:
        options += [("cond_true", 0, len(toks) - 1, "1'b1"), ("cond_false", 0, len(toks) - 1, "1'b0")]
    return options


def select_condition(kind, toks):
    """Condition tokens of the ?: that is an assignment's outermost operator, if on one line."""
    if kind != "assign":
        return None
    texts = [tok.text for tok in toks]
    mark = first_at(texts, 0, ("?",))
    if mark <= 0 or len({tok.line for tok in toks[:mark]}) != 1:
        return None
    return toks[:mark]


def candidates(path):
    """Candidate lines of one file as (line, class, options), and the file's lines."""
    lines = Path(path).read_text().split("\n")
    per_line = {}
    for kind, name, toks in regions(tokenize("\n".join(lines))):
        words = name.lower().split("_")
        words = words[:-1] if words[-1] in ("q", "d", "o", "i", "n", "ni") else words
        control = kind in ("cond", "case") or any(
            word in CONTROL_WORDS or word.endswith(("valid", "ready", "last", "count", "state"))
            for word in words)
        by_line = collections.defaultdict(list)
        for tok in toks:
            by_line[tok.line].append(tok)
        select = select_condition(kind, toks)
        for number, line_toks in by_line.items():
            # A forced condition needs the whole condition on this line
            options = choices(kind if len(by_line) == 1 else "expr", line_toks)
            if select and select[0].line == number:
                first, last = line_toks.index(select[0]), line_toks.index(select[-1])
                options += [("select_0_1", first, last, "1'b0"), ("select_0_1", first, last, "1'b1")]
            if options:
                entry = per_line.setdefault(number, [False, []])
                entry[0] |= control
                entry[1] += [(op, line_toks, first, last, new) for op, first, last, new in options]
    return [(number, "control" if control else "data", options)
            for number, (control, options) in sorted(per_line.items())
            if "\t" not in lines[number - 1]], lines


def git(*words):
    return subprocess.run(["git", *words], check=True, capture_output=True, text=True).stdout


def blame(path, since, head="HEAD"):
    """Per line of a file at head: (commit, line in that commit, file in that commit, boundary)."""
    found, entry = [], None
    for line in git("blame", "-w", "-M", "-C", "-C", "--line-porcelain", f"{since}..{head}", "--",
                    path).split("\n"):
        words = line.split(" ")
        if line.startswith("\t"):
            found.append(entry)
        elif re.fullmatch(r"[0-9a-f]{40}", words[0]) and len(words) >= 3:
            entry = [words[0], int(words[1]), path, False]
        elif words[0] == "filename":
            entry[2] = line[len("filename "):]
        elif words[0] == "boundary":
            entry[3] = True
    return found


def removed_lines(commit):
    """Lines of the RTL that a commit removed, as (file, line, text), against its first parent."""
    removed, path, number = [], None, 0
    for line in git("diff", "-w", "-U0", "--no-renames", f"{commit}^", commit, "--", "rtl").split("\n"):
        header = re.match(r"@@ -(\d+)", line)
        if line.startswith("--- "):
            path = line[len("--- a/"):] if line != "--- /dev/null" else None
        elif header:
            number = int(header[1])
        elif line.startswith("-") and not line.startswith("---") and path:
            removed.append((path, number, " ".join(line[1:].split())))
            number += 1
    return removed


def added_lines(path, since, refactors=()):
    """Line numbers of a file that were added or changed after the commit since.

    A line counts when git blame, following moved and copied lines, puts it on
    a commit after since. A line that blame puts on a refactor commit (one that
    only moves and renames code) takes the status of the line that commit
    removed and that is most like it, so that a moved line whose names changed
    counts only where it was first written after since.
    """
    if git("status", "--porcelain", "--", path).strip():
        sys.exit(f"draw: {path} differs from HEAD; commit it before a draw with --since")
    refactors = {git("rev-parse", commit).strip() for commit in refactors}
    blames, removed, texts = {}, {}, {}

    def show(commit, file):
        if (commit, file) not in texts:
            texts[(commit, file)] = git("show", f"{commit}:{file}").split("\n")
        return texts[(commit, file)]

    def context(lines, number):
        return " ".join(" ".join(lines[number - 1 + step].split()) for step in (-2, -1, 1, 2)
                        if 0 <= number - 1 + step < len(lines))

    def fresh(file, head, number):
        if (file, head) not in blames:
            blames[(file, head)] = blame(file, since, head)
        commit, origin, source, boundary = blames[(file, head)][number - 1]
        if boundary:
            return False
        if commit not in refactors:
            return True

        # Follow a refactored line to the removed line most like it, telling
        # copies of one text apart by the lines around them
        if commit not in removed:
            removed[commit] = removed_lines(commit)
        lines = show(commit, source)
        text = " ".join(lines[origin - 1].split())
        scores = [(difflib.SequenceMatcher(None, text, old_text).ratio(), old_file, old_number)
                  for old_file, old_number, old_text in removed[commit]]
        score = max(scores, default=(0,))[0]
        near = [(context(show(f"{commit}^", old_file), old_number), old_file, old_number)
                for ratio, old_file, old_number in scores if ratio == score]
        _, old_file, old_number = max(
            ((difflib.SequenceMatcher(None, context(lines, origin), old_context).ratio(), old_file,
              old_number) for old_context, old_file, old_number in near), default=(0, None, 0))
        if score < 0.6:
            return False
        return fresh(old_file, f"{commit}^", old_number)

    return {number for number in range(1, len(blame(path, since)) + 1) if fresh(path, "HEAD", number)}


def drawn_lines(rows, path, lines):
    """Lines of a file that rows of the table already change, found as the runner finds them."""
    numbers = set()
    for row in rows:
        if row[2] != path:
            continue
        # Follow a row whose line has moved to the nearest line with its text
        holding = [index + 1 for index, line in enumerate(lines) if line.split() == row[4].split()]
        numbers.add(min(holding, key=lambda line: abs(line - int(row[3]))) if holding else int(row[3]))
    return numbers


def allocate(counts, total):
    """Largest-remainder shares of total in proportion to counts."""
    whole = sum(counts.values())
    exact = {key: total * value / whole if whole else 0 for key, value in counts.items()}
    share = {key: int(value) for key, value in exact.items()}
    extra = total - sum(share.values()) if whole else 0
    for key in sorted(counts, key=lambda key: (share[key] - exact[key], key))[:extra]:
        share[key] += 1
    return share


def filelist_files(path, seen=None):
    """Every source file of a file list, following -F and -f."""
    path, seen = Path(path), set() if seen is None else seen
    if not path.is_file() or path.resolve() in seen:
        return set()
    seen.add(path.resolve())
    files, words = set(), shlex.split(path.read_text(), comments=True)
    for index, word in enumerate(words):
        if word in ("-F", "-f") and index + 1 < len(words):
            files |= filelist_files(path.parent / words[index + 1] if word == "-F" else words[index + 1], seen)
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] not in ("-F", "-f")):
            files.add((path.parent / word).resolve())
    return files


def own_test(path, tests):
    """The unit's broadest test: its own testbench, random, full build, first listed."""
    unit, target = Path(path).stem, Path(path).resolve()
    ranked = [(top != "tb_" + unit, not filelist.startswith("dv/unit/"), "random" not in name,
               "small" in name, bool(re.search(r"_s\d+$", name)), order, name)
              for order, (name, top, filelist) in enumerate(tests) if target in filelist_files(filelist)]
    return min(ranked)[-1] if ranked else None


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
    parser.add_argument("--since", help="draw only from lines added after this commit")
    parser.add_argument("--refactor", action="append", default=[],
                        help="with --since, a commit that only moves and renames code")
    args = parser.parse_args()
    table, listing = Path(args.table), Path(args.out) / "candidates.txt"
    rows = [line.split("\t") for line in (table.read_text().splitlines() if table.exists() else [])
            if line and not line.startswith(("#", "id\t"))]
    tests = [words[:3] for words in (shlex.split(line, comments=True)
                                     for line in Path(args.list).read_text().splitlines()) if len(words) >= 4]
    overrides = dict(item.split("=", 1) for item in args.test)

    # List the candidate lines of each unit by class, leaving out lines already drawn
    print(f"draw: scanning {len(args.files)} files", flush=True)
    pool, sources, counts = {}, {}, {"control": {}, "data": {}}
    for path in args.files:
        found, sources[path] = candidates(path)
        if args.since:
            fresh = added_lines(path, args.since, args.refactor)
            found = [entry for entry in found if entry[0] in fresh]
        taken = drawn_lines(rows, path, sources[path])
        pool.update({(path, number): (klass, options) for number, klass, options in found
                     if number not in taken})
        for klass in counts:
            counts[klass][path] = sum(key[0] == path and pool[key][0] == klass for key in pool)
        print(f"draw: {path}: {counts['control'][path]} control and {counts['data'][path]} data lines",
              flush=True)

    # Split the count in half by class, each half in proportion to the units' lines
    shares = {"control": allocate(counts["control"], args.count // 2),
              "data": allocate(counts["data"], args.count - args.count // 2)}

    # Shuffle every candidate once with a seeded random source
    listing.parent.mkdir(parents=True, exist_ok=True)
    listing.write_text("".join(f"{path}:{number}\n" for path, number in sorted(pool)))
    digest = hashlib.sha256(listing.read_bytes()).hexdigest()
    command = (f"shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:{args.seed} -nosalt "
               f"< /dev/zero 2> /dev/null) {listing}")
    print(f"draw: {command}", flush=True)
    shuffled = subprocess.run(["bash", "-c", command], check=True, capture_output=True,
                              text=True).stdout.split()
    if len(shuffled) != len(pool):
        sys.exit("draw: shuf returned a different number of lines")

    # Take lines in shuffled order until each unit's class share is full, and pick
    # each line's fault from its choices by a hash of the seed and the place
    first_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    drawn = []
    for entry in shuffled:
        path, number = entry.rsplit(":", 1)
        number = int(number)
        klass, options = pool[(path, number)]
        if shares[klass][path] == 0:
            continue
        shares[klass][path] -= 1
        options.sort(key=lambda item: (OPERATORS.index(item[0]), item[1][item[2]].col))
        key = hashlib.sha256(f"{args.seed}:{path}:{number}".encode()).digest()
        operator, toks, first, last, new = options[int.from_bytes(key[:4], "big") % len(options)]
        source, unit = sources[path][number - 1], Path(path).stem
        mutated = source[:toks[first].col] + new + source[toks[last].col + len(toks[last].text):]
        test = overrides.get(unit) or own_test(path, tests)
        if not test:
            sys.exit(f"draw: no test found for {unit}; name one with --test {unit}=TEST")
        drawn.append([f"M{first_id + len(drawn):03d}", unit, path, str(number), source.strip(),
                      mutated.strip(), klass, operator, test, "active"])
    missing = sum(sum(share.values()) for share in shares.values())
    if missing:
        sys.exit(f"draw: {missing} shares could not be filled")

    # Append to the table, never touching earlier rows
    lines = [] if rows or table.exists() else HEADER + ["\t".join(COLUMNS)]
    call = " ".join(["dv/scripts/draw_mutants.py", "--count", str(args.count), "--seed", args.seed]
                    + (["--since", args.since] if args.since else [])
                    + [word for commit in args.refactor for word in ("--refactor", commit)] + args.files)
    lines += [f"# Draw of {args.count} from {len(pool)} candidate lines (sha256 {digest[:16]} of",
              f"# {listing.name}), seed {args.seed}: {call}",
              f"# shuf: {command.replace(str(listing), listing.name)}"] + ["\t".join(row) for row in drawn]
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("a") as handle:
        handle.write("".join(line + "\n" for line in lines))
    for row in drawn:
        print(f"draw: {row[0]} {row[2]}:{row[3]} {row[6]} {row[7]} -> {row[8]}", flush=True)
    print(f"draw: appended {len(drawn)} rows to {table}")


if __name__ == "__main__":
    main()
