#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.dont_write_bytecode = True
import mutant_table  # noqa: E402

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
KEYWORDS = ("always|always_comb|always_ff|begin|case|default|end|endcase|endfunction|endgenerate|"
            "endmodule|endtask|for|function|generate|genvar|import|input|int|localparam|logic|module|"
            "output|parameter|priority|task|typedef|unique|wire")
SKIP = re.compile(rf"^(//|/\*|\*|\)|(?!end\s+else\s+if)({KEYWORDS})\b|else\b(?!\s+if))|"
                  r"^if\s*\(\s*!rst_ni\s*\)|^\.[A-Z][A-Z0-9_]*\s*\(|^\w+\s+#?\(?$|^\w+(::\w+)?\s+\w+(\s*\[.*\])*\s*[;,]$")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\b")
CONTROL_WORDS = {"valid", "ready", "state", "en", "enable", "ptr", "head", "tail", "count",
                 "grant", "full", "empty", "busy", "pending", "done", "active", "credit", "fire",
                 "push", "pop", "hit", "turn", "free", "alloc", "last", "take"}


def top_level(text, tokens):
    """Matches of the given operators outside any bracket."""
    depth, found = 0, []
    for match in re.finditer(r"[(\[{]|[)\]}]|&&|\|\||\?|:|(?<![&|])[&|](?![&|=])", text):
        token = match.group()
        depth += (token in "([{") - (token in ")]}")
        if depth == 0 and token in tokens:
            found.append(match)
    return found


def split(code):
    """Head, expression and tail of a line, so that a fault touches the expression only."""
    for pattern in (r"^(\.\w+\s*\()(.*)(\)\s*,?)$", r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)(?:\s*begin)?)$",
                    r"^((?:assign\s+)?[^=<>!?]+?\s*<?=(?!=)\s*)(.*?)(;?)$"):
        match = re.match(pattern, code)
        if match:
            return match.groups()
    return "", code, ""


def swap(pattern, pairs):
    return lambda head, expression: re.sub(pattern, lambda m: pairs[m.group()], expression, count=1)


def change_constant(head, expression):
    flips = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1", "+ 1": "+ 2", "- 1": "- 2"}
    for match in re.finditer(r"1'b[01]|(?<![\w'])'[01](?!\w)|[+-] 1(?![\w'])", expression):
        before = expression[:match.start()]
        if before.count("[") == before.count("]"):
            return before + flips[match.group()] + expression[match.end():]
    return expression


def drop_term(head, expression):
    terms = top_level(expression, {"&&", "||", "&", "|"})
    if CONDITION.match(head) or not terms or len({t.group() for t in terms}) != 1 or "?" in expression:
        return expression
    return expression[:terms[-1].start()].rstrip()


def swap_ternary(head, expression):
    questions, colons = top_level(expression, {"?"}), top_level(expression, {":"})
    if len(questions) != 1 or len(colons) != 1:
        return expression
    question, colon = questions[0], colons[0]
    return (expression[:question.end()] + " " + expression[colon.end():].strip() + " : " +
            expression[question.end():colon.start()].strip())


# Operators in their order of preference, each giving the new expression
OPERATORS = {
    "invert_condition": lambda head, expression: (f"!({expression})" if CONDITION.match(head)
                                                  else expression),
    "swap_logical": swap(r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "swap_equality": swap(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "swap_relational": swap(r"(?<![<>=-])(<=|>=|<|>)(?![<>=])",
                            {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    "change_constant": change_constant,
    "drop_term": drop_term,
    "swap_ternary": swap_ternary,
    "drop_negation": swap(r"!(?!=)", {"!": ""}),
}


def candidates():
    """One candidate per logic line of the units' RTL, with its fault and kind."""
    found = []
    for path in sorted((ROOT / "rtl").glob("chx_*.sv")):
        unit = mutant_table.unit_of(path)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0].strip()
            if not code or SKIP.search(code):
                continue
            head, expression, tail = split(code)
            for name, operator in OPERATORS.items():
                new = head + operator(head, expression) + tail
                if new != code and new.count("(") == new.count(")"):
                    words = set(re.split(r"\W|_", head.lower()))
                    control = (CONDITION.match(head) or words & CONTROL_WORDS or
                               (re.search(r"&&|\|\||[=!]=|[<>]|!", expression) and
                                not top_level(expression, {"?"})))
                    found.append({"unit": unit, "file": str(path.relative_to(ROOT)),
                                  "line": number, "kind": "control" if control else "data",
                                  "operator": name, "old": code, "new": new})
                    break
    return found


def shuffled(keys, seed_file):
    """The keys in shuf's order, from a random source stretched out of the seed."""
    seed = Path(seed_file).read_bytes().strip()
    with tempfile.NamedTemporaryFile() as source:
        for counter in range(1 << 14):
            source.write(hashlib.sha256(seed + counter.to_bytes(4, "big")).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys),
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Add one-line RTL faults to the mutant table.")
    parser.add_argument("--add", type=int, required=True, help="rows to add")
    args = parser.parse_args()

    table = HERE / "mutants.rst"
    rows = mutant_table.read_table(table) if table.exists() else []
    tests = mutant_table.read_tests(ROOT / "dv/tests/tests.list")

    # Leave out lines already in the table
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates() if (c["file"], c["old"]) not in taken]
    by_key = {f"{c['file']}:{c['line']}": c for c in pool}
    print(f"draw: {len(pool)} candidate lines, {len(rows)} rows in {table}")

    # Keep the table half control logic
    control = sum(row["kind"] == "control" for row in rows)
    want = {"control": min(args.add, max(0, (len(rows) + args.add + 1) // 2 - control))}
    want["data"] = args.add - want["control"]

    number = max((int(row["id"][1:]) for row in rows), default=0)
    for key in shuffled(list(by_key), HERE / "seed.txt"):
        candidate = by_key[key]
        if want[candidate["kind"]] == 0:
            continue
        want[candidate["kind"]] -= 1
        number += 1
        prefix = mutant_table.UNITS[candidate["unit"]]
        test = next((name for name, words in tests.items()
                     if Path(words[1]).name.startswith(prefix)), "random_coherent")
        rows.append({**candidate, "id": f"m{number:02d}", "test": test, "status": "not yet run",
                     "reason": ""})
        print(f"draw: {rows[-1]['id']} {key} {candidate['kind']} {candidate['operator']} -> {test}")

    if any(want.values()):
        sys.exit(f"error: too few candidate lines, {want['control']} control and "
                 f"{want['data']} data rows not drawn")
    mutant_table.write_table(table, rows)
    print(f"draw: {args.add} rows added, {len(rows)} in {table}")


if __name__ == "__main__":
    main()
