#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutation table."""

import argparse
import hashlib
import re
import sys

CONTROL_WORDS = {
    "abort", "active", "busy", "count", "credit", "done", "empty", "en", "enable", "error",
    "fire", "first", "flag", "full", "grant", "hit", "idle", "last", "lock", "match", "mode",
    "ok", "owner", "pending", "pointer", "power", "ready", "release", "ren", "request", "select",
    "settle", "stall", "start", "state", "valid", "wen",
}

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<=\s)\+\s*(?=(\d+'[bdh])?1\b)", "- "),
    ("minus_to_plus", r"(?<=\s)-\s*(?=(\d+'[bdh])?1\b)", "+ "),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("le_to_lt", r"<=", "<"),
    ("gt_to_ge", r"(?<![>-])>(?![>=])", ">="),
    ("ge_to_gt", r">=", ">"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|])", "&"),
    ("drop_negation", r"!(?=[A-Za-z_(])", ""),
    ("drop_enable", r"\s*&&\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])?(?=\s*[);?]|\s*$)", ""),
    ("invert_condition", None, None),
    ("invert_value", None, None),
    ("stuck_at_zero", None, None),
]

GENERIC_FAULTS = ("invert_value", "stuck_at_zero")

ASSIGN_RE = re.compile(r"^(\s*(?:[\w']+\s*:\s*)?)([A-Za-z_][\w.\[\]:+\-\s']*?)\s*(<=|=)(?!=)\s*(.*)$")
PORT_RE = re.compile(r"^\s*\.(\w+)\s*\(")
CONDITION_RE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?)(if|case)\s*\(")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def is_control_name(name):
    without_index = re.sub(r"\[[^\]]*\]", "", name)
    return any(part in CONTROL_WORDS for part in re.split(r"[._\s]+", without_index.lower()))


def regions(code):
    """The span of the expression that may be mutated and the kind of line."""
    condition = CONDITION_RE.match(code)
    if condition:
        start = code.index("(", condition.end() - 1)
        end = matching_paren(code, start)
        if end < 0:
            return None
        return "condition", start + 1, end
    port = PORT_RE.match(code)
    if port:
        start = code.index("(", port.start(1))
        end = matching_paren(code, start)
        if end < 0 or re.fullmatch(r"\s*[\w.]+(\[[^\]]*\])*\s*", code[start + 1:end]):
            return None
        return "port:" + port.group(1), start + 1, end
    assign = ASSIGN_RE.match(code)
    if assign and code.endswith(";"):
        return "assign:" + assign.group(2).strip(), assign.start(4), len(code) - 1
    return None


def faults(code, span):
    _, start, end = span
    expression = code[start:end]
    found = []
    for name, pattern, replacement in OPERATORS:
        if name == "invert_condition":
            if span[0] == "condition" and not code.lstrip().startswith(("case", "unique", "priority")):
                found.append((name, code[:start] + "!(" + expression + ")" + code[end:]))
            continue
        if name in ("invert_value", "stuck_at_zero"):
            constant = re.fullmatch(r"\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*", expression)
            if span[0] != "condition" and not constant:
                value = "~(" + expression.strip() + ")" if name == "invert_value" else "'0"
                found.append((name, code[:start] + value + code[end:]))
            continue
        match = re.search(pattern, expression)
        if not match:
            continue
        mutated = expression[:match.start()] + replacement + expression[match.end():]
        if name == "drop_enable" and not mutated.strip():
            continue
        if mutated != expression:
            found.append((name, code[:start] + mutated + code[end:]))
    return found


def candidates(path):
    """Yield (line, class, text, faults) for every line that can take a fault."""
    with open(path, encoding="utf-8") as source:
        lines = source.read().splitlines()
    # a line whose text repeats in its file could not be found again once the file changes
    repeated = {text.strip() for text in lines if [line.strip() for line in lines].count(text.strip()) > 1}
    in_block = False
    depth = 0
    in_assign = False
    in_comment = False
    for number, raw in enumerate(lines, 1):
        code = raw
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        if "/*" in code:
            before, _, after = code.partition("/*")
            if "*/" not in after:
                in_comment = True
            code = before
        code = strip_comment(code)
        stripped = code.strip()
        if not stripped:
            continue
        words = re.findall(r"\b(begin|end|always_ff|always_comb|always_latch|always|assign)\b", stripped)
        starts_block = any(word.startswith("always") for word in words)
        if starts_block:
            in_block = True
            depth = 0
            if "begin" not in words and stripped.endswith(";"):
                in_block = False
                continue
        kind = None
        if in_block and not starts_block:
            kind = "block"
        elif stripped.startswith("assign ") or in_assign:
            kind = "assign"
        elif PORT_RE.match(code):
            kind = "port"
        if in_block:
            depth += words.count("begin") - words.count("end")
            if depth <= 0 and not starts_block and (words.count("end") or stripped.endswith(";")):
                in_block = False
        if stripped.startswith("assign "):
            in_assign = not stripped.endswith(";")
        elif in_assign and stripped.endswith(";"):
            in_assign = False
        if kind is None or "$" in stripped or re.match(r"^\s*for\b", stripped):
            continue
        if raw.strip() in repeated or re.search(r"\bif\s*\(\s*!\s*rst\w*\s*\)", stripped):
            continue
        # blank the keyword so that the assignment pattern applies and columns stay put
        keyword = code.find("assign ") if kind == "assign" else -1
        probe = code[:keyword] + " " * 7 + code[keyword + 7:] if keyword >= 0 else code
        span = regions(probe)
        if span is None:
            continue
        if span[0] == "condition":
            line_class = "control" if kind == "block" else "datapath"
        else:
            control = is_control_name(span[0].split(":", 1)[1])
            line_class = "control" if control else "datapath"
        options = faults(probe, span)
        if keyword >= 0:
            options = [(name, text[:keyword] + "assign " + text[keyword + 7:]) for name, text in options]
        # the generic value faults only where no operator fault applies
        specific = [option for option in options if option[0] not in GENERIC_FAULTS]
        if specific:
            options = specific
        if options:
            yield number, line_class, raw, options


def command_candidates(args):
    for path in args.files:
        for number, line_class, raw, options in candidates(path):
            names = ",".join(name for name, _ in options)
            print(f"{path}\t{number}\t{line_class}\t{names}\t{raw.strip()}")


def command_render(args):
    for number, _, raw, options in candidates(args.file):
        if number == args.line:
            for name, text in options:
                if name == args.operator:
                    print(text.strip())
                    return 0
    print(f"no fault {args.operator} at {args.file}:{args.line}", file=sys.stderr)
    return 1


def command_apply(args):
    """Replace the line holding the old text, found by number or, if it moved, by its text."""
    with open(args.file, encoding="utf-8") as source:
        lines = source.read().split("\n")
    index = args.line - 1
    if not (0 <= index < len(lines) and lines[index].strip() == args.old):
        matches = [number for number, text in enumerate(lines) if text.strip() == args.old]
        if len(matches) != 1:
            print(f"line gone: {args.file}:{args.line}", file=sys.stderr)
            return 3
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + args.new
    with open(args.file, "w", encoding="utf-8") as target:
        target.write("\n".join(lines))
    print(index + 1)
    return 0


def command_random(args):
    """A fixed byte stream for shuf --random-source, made from the seed."""
    output = sys.stdout.buffer
    for block in range(args.blocks):
        output.write(hashlib.sha256(f"{args.seed}:{block}".encode()).digest())
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    listing = commands.add_parser("candidates")
    listing.add_argument("files", nargs="+")
    render = commands.add_parser("render")
    render.add_argument("file")
    render.add_argument("line", type=int)
    render.add_argument("operator")
    apply = commands.add_parser("apply")
    apply.add_argument("file")
    apply.add_argument("line", type=int)
    apply.add_argument("old")
    apply.add_argument("new")
    random = commands.add_parser("random")
    random.add_argument("seed")
    random.add_argument("--blocks", type=int, default=32768)
    args = parser.parse_args()
    handlers = {"candidates": command_candidates, "render": command_render,
                "apply": command_apply, "random": command_random}
    return handlers[args.command](args) or 0


if __name__ == "__main__":
    sys.exit(main())
