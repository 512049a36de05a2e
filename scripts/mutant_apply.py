#!/usr/bin/env python3
# =============================================================================
# mutant_apply.py
# Mutation operators and line replacement for mutants
# =============================================================================
"""mutant_apply.py mutate        reads lines on stdin, prints the mutated line or ''
   mutant_apply.py replace FILE LINE OLD NEW   prints the line replaced, exits 3
                                               if OLD is gone or not unique
   mutant_apply.py locate FILE LINE OLD        prints the line of OLD, exits 3
                                               if OLD is gone or not unique
   A file that cannot be read or written exits 4 with one line on stderr."""

import re
import sys


def negate_if(line):
    start = line.find("if (")
    if start < 0:
        return None
    open_paren = start + 3
    depth = 0
    for index in range(open_paren, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                inner = line[open_paren + 1:index]
                return line[:open_paren] + "(!(" + inner + "))" + line[index + 1:]
    return None


def regex_op(pattern, replacement):
    def apply(line):
        new, count = re.subn(pattern, replacement, line, count=1)
        return new if count else None
    return apply


# Fixed operator list, first applicable wins
OPERATORS = [
    regex_op(r"==", "!="),
    regex_op(r"!=", "=="),
    regex_op(r"&&", "||"),
    regex_op(r"\|\|", "&&"),
    regex_op(r">=", ">"),
    regex_op(r"(?<=[\w)\]] )<(?=[ (\w])", "<="),
    regex_op(r"\+ 1", "- 1"),
    regex_op(r"- 1", "+ 1"),
    regex_op(r"1'b1", "1'b0"),
    regex_op(r"1'b0", "1'b1"),
    negate_if,
    regex_op(r"(?<![&|^~])&(?![&])", "|"),
    regex_op(r"(?<![&|^~])\|(?![|])", "&"),
    regex_op(r"~(?![^&|])", ""),
    regex_op(r"!(?!=)", ""),
]


def mutate(line):
    code = line.split("//", 1)[0]
    comment = line[len(code):]
    for operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            return new + comment
    return ""


def find_line(lines, line_no, old):
    if 1 <= line_no <= len(lines) and lines[line_no - 1] == old:
        return line_no

    # Edits above the row shift its line, so the old text is looked up
    # instead, and taken only where it occurs exactly once in the file
    matches = [index + 1 for index, text in enumerate(lines) if text == old]
    if len(matches) == 1:
        return matches[0]
    return None


def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "mutate":
        for line in sys.stdin:
            print(mutate(line.rstrip("\n")))
        return 0
    if len(sys.argv) == 5 and sys.argv[1] == "locate":
        found = find_line(read_lines(sys.argv[2]), int(sys.argv[3]), sys.argv[4])
        if found is None:
            return 3
        print(found)
        return 0
    if len(sys.argv) == 6 and sys.argv[1] == "replace":
        path, line_no, old, new = sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
        lines = read_lines(path)
        found = find_line(lines, line_no, old)
        if found is None:
            return 3
        lines[found - 1] = new
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        print(found)
        return 0
    print(__doc__, file=sys.stderr)
    return 2


if __name__ == "__main__":
    try:
        sys.exit(main())
    except OSError as error:
        print("mutant_apply: %s: %s" % (error.filename, error.strerror), file=sys.stderr)
        sys.exit(4)
