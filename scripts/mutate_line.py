#!/usr/bin/env python3
"""Apply the first fault from a fixed operator list that matches a line.

mutate_line.py LINE            first fault of the general list
mutate_line.py --kind K LINE   first fault of kind K, or nothing when the line is not of kind K
mutate_line.py --classify OLD NEW   the kind of a drawn fault
mutate_line.py --candidates K FILE...   every line of kind K in the files, as file and line
"""
import re
import sys

# Lines that are never drawn: comments, checks and declarations
SKIP = re.compile(r"^\s*//|assert|assume|cover|\$display|\$error|\$fatal|localparam|parameter|"
                  r"typedef|import|\binput\b|\boutput\b")

# Fixed operator list of the first draw, tried in order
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

# Per-kind operator lists: which lines belong to the kind, then the faults in order
LOGIC = [(r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"), (r"!(?=[\w(])", "")]
BOUNDARY = [
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<=(?=\s*[^=])", "<"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
]
KINDS = {
    "control": (r"\b(if|case|state|valid|ready|busy|done|full|empty|last|first|req|grant|ack)\b",
                LOGIC),
    "arithmetic": (r"( [+*-] | << | >> )",
                   [(r" \+ ", " - "), (r" - ", " + "), (r" \* ", " + "), (r" << ", " >> "),
                    (r" >> ", " << ")]),
    "boundary": (r"[^<>=!](<|>|<=|>=)[^<>=]", BOUNDARY),
    "error": (r"\b\w*(err|error|bad|fail|illegal|invalid|overflow|timeout|watchdog|conceal|"
              r"lost|broken|corrupt)\w*\b",
              [(r"1'b1", "1'b0"), (r"\|\|", "&&"), (r"==", "!="), (r"!=", "=="),
               (r"!(?=[\w(])", "")]),
    "parity": (r"\b\w*(field(?!s)|parity|bottom|mbaff|paff)\w*\b",
               [(r"!(?=[\w(])", ""), (r"==", "!="), (r"!=", "=="), (r"1'b1", "1'b0"),
                (r"1'b0", "1'b1"), (r"&&", "||"), (r"\|\|", "&&")]),
}


def apply(line, operators):
    code, _, comment = line.partition("//")
    for pattern, replacement in operators:
        for match in re.finditer(pattern, code):
            before = code[: match.start()]
            # A <= outside parentheses is a nonblocking assignment, not a comparison
            if match.group(0) == "<=" and before.count("(") <= before.count(")"):
                continue
            return before + replacement + code[match.end():] + (("//" + comment) if comment else "")
    return ""


def mutate(line):
    return apply(line, OPERATORS)


def mutate_kind(line, kind):
    selector, operators = KINDS[kind]
    code = line.partition("//")[0]
    if not re.search(selector, code):
        return ""
    if kind == "boundary":
        # A boundary needs a comparison with a limit, not a nonblocking assignment alone. A loop
        # bound is left out, because one more pass only reads or writes past an array's end.
        if re.search(r"\bfor\b", code) or not any(apply(code, [op]) for op in BOUNDARY):
            return ""
    return apply(line, operators)


def classify(old, new):
    """Name the kind that a drawn fault covers, from the line and the text it changed."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    removed = old[prefix:len(old) - suffix]
    added = new[prefix:len(new) - suffix]
    around = old[max(0, prefix - 1):len(old) - suffix + 1]
    code = old.partition("//")[0]
    if re.search(KINDS["parity"][0], code):
        return "parity"
    if re.search(KINDS["error"][0], code) and re.search(r"[01|]", removed + added):
        return "error"
    if re.search(r"[<>]", around) and (removed + added).strip("=") == "":
        return "boundary"
    if re.search(r"[+*-]|<<|>>", removed) and re.search(r"[+*-]|<<|>>", added):
        return "arithmetic"
    return "control"


if __name__ == "__main__":
    if sys.argv[1] == "--candidates":
        for path in sys.argv[3:]:
            for number, text in enumerate(open(path).read().split("\n"), 1):
                if not SKIP.search(text) and mutate_kind(text, sys.argv[2]):
                    sys.stdout.write(f"{path}\t{number}\n")
        sys.stdout.flush()
    elif sys.argv[1] == "--kind":
        print(mutate_kind(sys.argv[3], sys.argv[2]))
    elif sys.argv[1] == "--classify":
        print(classify(sys.argv[2], sys.argv[3]))
    else:
        print(mutate(sys.argv[1]))
