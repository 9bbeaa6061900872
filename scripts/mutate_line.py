#!/usr/bin/env python3
"""Apply the first fault from the fixed operator list that matches a line."""
import re
import sys

# Fixed operator list, tried in order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<=(?=\s*[^=])", "<"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w(])", ""),
]


def mutate(line):
    code, _, comment = line.partition("//")
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            before = code[: match.start()]
            # A <= outside parentheses is a nonblocking assignment, not a comparison
            if match.group(0) == "<=" and before.count("(") <= before.count(")"):
                continue
            return before + replacement + code[match.end():] + (("//" + comment) if comment else "")
    return ""


if __name__ == "__main__":
    print(mutate(sys.argv[1]))
