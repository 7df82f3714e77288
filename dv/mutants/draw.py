#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SOURCES = r"rtl/(bank|fabric|lib|iop|csr)/[^/]+\.v|rtl/yl2_top\.v"
TESTS = {
    "lib": "dv/unit/lib/run.sh",
    "mem": "dv/unit/mem/run.sh",
    "tagpipe": "dv/unit/lookup/run.sh",
    "dir": "dv/unit/lookup/run.sh",
    "repl": "dv/unit/lookup/run.sh",
    "mshr": "dv/unit/miss/run.sh",
    "snoop": "dv/unit/miss/run.sh",
    "data": "dv/unit/data/run.sh",
    "xbar": "dv/unit/fabric/run.sh",
    "cport": "dv/unit/fabric/run.sh",
    "pref": "dv/unit/pref/run.sh",
    # the fabric bench builds yl2_top around bank models and holds the I/O port bench
    "top": "dv/unit/fabric/run.sh",
    "iop": "dv/unit/fabric/run.sh",
    # units without a bench of their own name one entry of the top-level list
    "csr": "dv/tb/run.sh csr_regs SETS=32 1 400000",
    "bank": "dv/tb/run.sh",
}
COUNTER_WORDS = {"count", "cnt", "ptr", "credit", "credits", "phase", "fsm"}
SKIP = re.compile(r"^\s*(integer|genvar|localparam|parameter|function|task|module|endmodule|for|always|"
                  r"initial)\b|"
                  r"^\s*\.\w+\s*\(\s*[\w\[\]:+]*\s*\),?\s*$|"
                  r"[$\"`]|\bunused")
DECLARATION_ONLY = re.compile(r"^\s*(input|output|inout|wire|reg)\b")
DECLARATION = re.compile(r"^\s*(?:input|output|inout|wire|reg)\b(?:\s+(?:wire|reg|signed))*\s*"
                         r"(\[[^\]]*\])?\s*([A-Za-z_]\w*)\s*(\[)?")
# in order of preference, so the rarer faults are not crowded out by stuck bits
OPERATORS = ["compare", "arith", "eq", "ternary", "drop_or", "andor", "invert", "const", "stick"]
PATTERNS = {
    "invert": r"\bif\s*\(",
    "eq": r"(?<![=!<>])(==|!=)(?!=)",
    "andor": r"&&|\|\|",
    "const": r"1'b[01]",
    "compare": r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
    "arith": r"(?<![+-])[+-](?![:+-])",
    "drop_or": r"(?<!\|)\|\|?",
    "stick": r"(?<![\w.'$])[a-z_]\w*(\[[^\[\]:]*\])?",
    "ternary": r"\?",
}
SWAP = {"==": "!=", "!=": "==", "&&": "||", "||": "&&", "1'b1": "1'b0", "1'b0": "1'b1",
        "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
KEYWORDS = {"if", "else", "begin", "end", "case", "assign", "or"}


def scan(text):
    # nesting depth before each character and the end of the assignment operator
    depth, depths, assign_end = {"(": 0, "[": 0, "{": 0}, [], None
    for i, ch in enumerate(text):
        depths.append(dict(depth))
        if ch in "([{":
            depth[ch] += 1
        elif ch in ")]}":
            depth[{")": "(", "]": "[", "}": "{"}[ch]] -= 1
        elif ch == "=" and assign_end is None and not any(depth.values()):
            before, after = text[i - 1:i], text[i + 1:i + 2]
            if after != "=" and (before not in "=!<>" or (before == "<" and text[i - 2:i - 1] != "<")):
                assign_end = i + 1
    return depths, assign_end


def operand_end(text, start, stops):
    nest = 0
    for i in range(start, len(text)):
        if text[i] in "([{":
            nest += 1
        elif text[i] in ")]}":
            nest -= 1
            if nest < 0:
                return i
        elif nest == 0 and any(text.startswith(s, i) for s in stops):
            return i
    return None


def binary(text, index):
    return re.search(r"[\w)\]}]\s*$", text[:index]) is not None


def mutate(op, text, single_bits, vectors):
    depths, assign_end = scan(text)
    for m in re.finditer(PATTERNS[op], text):
        a, b, s = m.start(), m.end(), m.group()
        if assign_end is not None and a < assign_end and depths[a]["("] == 0:
            continue
        if op == "invert":
            close = operand_end(text, b, [])
            if close is not None:
                return text[:b] + "!(" + text[b:close] + ")" + text[close:]
        elif op in ("eq", "andor", "const", "compare"):
            return text[:a] + SWAP[s] + text[b:]
        elif op == "arith":
            if binary(text, a) and not depths[a]["["] and not depths[a]["{"]:
                return text[:a] + ("-" if s == "+" else "+") + text[b:]
        elif op == "drop_or":
            stops = ["||", "?", ":", ";", ","] + (["|", "&&"] if s == "|" else [])
            end = operand_end(text, b, stops)
            if binary(text, a) and not depths[a]["["] and end is not None:
                return text[:a].rstrip() + text[end:]
        elif op == "stick":
            name = s.split("[")[0]
            if name not in KEYWORDS and ((name in single_bits and not m.group(1)) or
                                         (name in vectors and m.group(1))):
                return text[:a] + "1'b0" + text[b:]
        elif op == "ternary":
            colon = operand_end(text, b, [":"])
            end = operand_end(text, colon + 1, [";", ","]) if colon and text[colon] == ":" else None
            if end is not None and "?" not in text[b:end]:
                left, right = text[b:colon].strip(), text[colon + 1:end].strip()
                return text[:b] + " " + right + " : " + left + text[end:]
    return None


def changed_lines(since, rev, path):
    diff = subprocess.run(["git", "diff", "--unified=0", since, rev, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        count = 1 if count == "" else int(count)
        numbers.update(range(int(start), int(start) + count))
    return numbers


def candidates(rev, path, keep=None):
    lines = subprocess.run(["git", "show", f"{rev}:{path}"], capture_output=True, text=True,
                           check=True).stdout.split("\n")
    unit = "lib" if "/lib/" in path else os.path.basename(path)[:-2].split("_")[1]
    single_bits, vectors, bit_arrays = set(), set(), set()
    for line in lines:
        declared = DECLARATION.match(line)
        if declared and not declared.group(3):
            (vectors if declared.group(1) else single_bits).add(declared.group(2))
        elif declared and not declared.group(1):
            bit_arrays.add(declared.group(2))

    in_header, in_comment, continued, control = False, False, False, False
    for number, line in enumerate(lines, 1):
        code = line.strip().split("//")[0].rstrip()
        drawable = keep is None or number in keep
        comment = line.strip()[len(code):]
        if in_comment or "/*" in code:
            in_comment = "*/" not in line and (in_comment or "/*" in code)
            continue
        in_header = in_header or code.startswith("module")
        if in_header or not code:
            in_header = in_header and not code.endswith(");")
            continue

        depths, assign_end = scan(code)
        if assign_end is not None:
            lhs = list(re.finditer(r"([A-Za-z_]\w*)\s*(\[[^=]*\])?\s*<?=$", code[:assign_end]))
            name, index = (lhs[-1].group(1), lhs[-1].group(2) or "") if lhs else ("", "")
            words = [w for w in re.split(r"[_\d]+", name) if w not in ("", "q", "t", "next")]
            one_bit = (name in single_bits and not index) or (
                (name in vectors or name in bit_arrays) and index.count("[") == 1 and ":" not in index)
            control = one_bit or bool(set(words) & COUNTER_WORDS)
        elif not continued:
            control = False
        control = control or re.search(r"\b(if|case)\s*\(", code) is not None
        continued = not code.endswith((";", "begin", "end", "endcase", "else")) and not code.endswith(":")

        signals = re.sub(r"\b(if|else|begin|end|case)\b|:\s*\w+\s*$", "", code)
        if SKIP.search(code) or (assign_end is None and DECLARATION_ONLY.match(code)):
            continue
        if not re.search(r"(?<!')\b[a-z]\w*", signals):
            continue
        if not drawable:
            continue
        ops = [op for op in OPERATORS if mutate(op, code, single_bits, vectors) is not None]
        if not ops:
            continue
        new = mutate(ops[0], code, single_bits, vectors) + comment
        yield [unit, path, str(number), "control" if control else "data", ops[0], line.strip(), new]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rev", default="HEAD")
    parser.add_argument("--seed", default="yl2-mutants")
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--first-id", type=int, default=1)
    parser.add_argument("--files", default=SOURCES, help="regular expression for the paths to draw from")
    parser.add_argument("--since", help="draw only lines added or changed after this revision")
    args = parser.parse_args()

    files = subprocess.run(["git", "ls-tree", "-r", "--name-only", args.rev, "--", "rtl"],
                           capture_output=True, text=True, check=True).stdout.split()
    paths = sorted(path for path in files if re.fullmatch(args.files, path))
    pool = [row for path in paths
            for row in candidates(args.rev, path, changed_lines(args.since, args.rev, path) if args.since else None)]

    # shuf reads its randomness from a stream fixed by the seed
    drawn = []
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(f"{args.seed}:{i}".encode()).digest() for i in range(1 << 15)))
        source.flush()
        for cls in ("control", "data"):
            rows = "".join("\t".join(r) + "\n" for r in pool if r[3] == cls)
            picked = subprocess.run(["shuf", f"--random-source={source.name}", "-n", str(args.per_class)],
                                    input=rows, capture_output=True, text=True, check=True).stdout
            drawn += [r.split("\t") for r in picked.splitlines()]

    if args.first_id == 1:
        print("# Deliberate test bugs. Each row is applied to a copy of the tree only, never to the product.")
        print("id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus")
    for number, row in enumerate(drawn, args.first_id):
        print("\t".join([f"m{number:02d}"] + row + [TESTS[row[0]], ""]))
    controls = sum(r[3] == "control" for r in pool)
    print(f"{len(pool)} candidate lines: {controls} control, {len(pool) - controls} data", file=sys.stderr)


if __name__ == "__main__":
    main()
