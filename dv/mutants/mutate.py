#!/usr/bin/env python3
"""One-line RTL faults for the mutant table."""

import re
import sys

# Operators, in the order in which the draw lists them
OPERATORS = ("invert", "eq_swap", "compare_off", "const_off", "and_or", "plus_minus",
             "drop_enable", "stuck")

# Names that mark control logic: state, handshakes, counters and enables
CONTROL = re.compile(
    r"valid|ready|state|St[A-Z]|count|_cnt|enable|_en\b|_en_|\ben\b|\bce\b|\bwe\b|start|"
    r"done|busy|grant|owner|credit|abort|push|pop|full|empty|fill|armed|pending|ptr|slot|"
    r"flush|take|clear|trigger|first|last|hold|req|ack|commit|soft|gate|limit|"
    r"timer|timeout|phase_q|stage_q|open|closed|(?<![a-z])free|issue|_idx|index|strobe|"
    r"since|active|record|beat|bin\b|mode|wait|frozen|hit_|1'b[01];|cand|cause|pkt|length|"
    r"symbol|serve|addr|older|word|gap|load|restore|pslverr|bank|tag|buffer|write|read|"
    r"access|psel|penable|stage\b|stage\[|step_q|drain|hdr_|group|strb|irq|front|_we\b|"
    r"promote|handshake|stall|stop")

SKIP_START = re.compile(
    r"^\s*(//|\.|`|input\b|output\b|inout\b|logic\b|localparam\b|parameter\b|typedef\b|module\b|"
    r"import\b|endmodule|case\b|unique\b|priority\b|for\b|genvar\b|always|default\b|end\b|begin\b|"
    r"\)|\}|[A-Za-z_]\w*\s*:\s*(begin)?\s*$)")
DECLARATION = re.compile(r"^\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,=]")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*\s*)(<=|=)(\s)")
IF_HEAD = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
RESET_IF = re.compile(r"if\s*\(\s*!\s*\w*rst_n\w*\s*\)")
ENUM_ITEM = re.compile(r"^\s*[A-Z][A-Za-z0-9]*\s*=")
TABLE_ITEM = re.compile(r"^\s*\d+'[bdh][0-9a-fA-F_]+\s*:\s*[\w.]+\s*=\s*[-\d'][\w']*\s*;")


def closing(text, start):
    """Index of the parenthesis that closes the one at start, or -1."""
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def regions(text):
    """Spans of the line that hold an expression: a condition, a right-hand side or a continuation."""
    match = IF_HEAD.match(text)
    if match:
        start = match.end() - 1
        end = closing(text, start)
        return [(start + 1, end if end >= 0 else len(text))]
    match = ASSIGN.match(text)
    if match:
        return [(match.end(), len(text))]
    return [(0, len(text))]


def bracket_depth(text):
    """Square-bracket depth before every character."""
    depth = []
    level = 0
    for char in text:
        depth.append(level)
        if char == "[":
            level += 1
        elif char == "]":
            level -= 1
    return depth


def first_match(text, pattern, spans, top_level=False):
    depth = bracket_depth(text)
    for start, end in spans:
        for match in re.finditer(pattern, text[start:end]):
            position = start + match.start()
            if top_level and depth[position] != 0:
                continue
            return position, start + match.end(), match
    return None


def operand_before(text, position):
    before = text[:position].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'")


def apply(op, text):
    """Return the line with the fault, or None when the operator does not apply."""
    spans = regions(text)
    if op in ("invert", "drop_enable"):
        match = IF_HEAD.match(text)
        if not match or RESET_IF.search(text):
            return None
        start = match.end() - 1
        end = closing(text, start)
        if end < 0:
            return None
        condition = text[start + 1:end]
        if op == "invert":
            return text[:start + 1] + "!(" + condition + ")" + text[end:]
        if condition.strip() == "1'b1":
            return None
        return text[:start + 1] + "1'b1" + text[end:]
    if op == "eq_swap":
        found = first_match(text, r"(?<![=!<>])(==|!=)(?!=)", spans)
        if not found:
            return None
        start, end, match = found
        return text[:start] + ("!=" if match.group(1) == "==" else "==") + text[end:]
    if op == "compare_off":
        found = first_match(text, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", spans)
        if not found:
            return None
        start, end, match = found
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return text[:start] + swap[match.group(1)] + text[end:]
    if op == "const_off":
        found = first_match(text, r"(?<![\w'$])(\d+)'d(\d+)\b|(?<![\w'$.])(\d+)\b(?!')", spans,
                            top_level=True)
        if not found:
            return None
        start, end, match = found
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            return text[:start] + f"{width}'d{value}" + text[end:]
        return text[:start] + str(int(match.group(3)) + 1) + text[end:]
    if op == "and_or":
        found = first_match(text, r"&&|\|\|", spans)
        if found:
            start, end, match = found
            return text[:start] + ("||" if match.group(0) == "&&" else "&&") + text[end:]
        depth = bracket_depth(text)
        for start, end in spans:
            for i in range(start, min(end, len(text))):
                if text[i] in "&|" and depth[i] == 0 and operand_before(text, i) \
                        and text[i + 1:i + 2] not in ("&", "|", "=") and text[i - 1] not in "~&|":
                    return text[:i] + ("|" if text[i] == "&" else "&") + text[i + 1:]
        return None
    if op == "plus_minus":
        depth = bracket_depth(text)
        for start, end in spans:
            for i in range(start, min(end, len(text))):
                if text[i] in "+-" and depth[i] == 0 and operand_before(text, i) \
                        and text[i + 1:i + 2] not in ("+", "-", ":", "=") and text[i - 1] not in "+-":
                    return text[:i] + ("-" if text[i] == "+" else "+") + text[i + 1:]
        return None
    if op == "stuck":
        match = ASSIGN.match(text)
        if not match or not text.rstrip().endswith(";"):
            return None
        value = text[match.end():].rstrip()[:-1].strip()
        if re.fullmatch(r"'0|\d*'[bdh]0+|0", value):
            if not re.fullmatch(r"1'b0", value):
                return None
            return text[:match.end()] + "1'b1;"
        return text[:match.end()] + "'0;"
    raise ValueError(op)


def candidate_lines(path):
    """Yield (line number, class, text) for lines that at least one operator changes."""
    lines = open(path, encoding="utf-8").read().split("\n")
    in_header = True
    vendor = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_header:
            if re.match(r"^\);", text):
                in_header = False
            continue
        if re.match(r"`ifdef\s+MGO_IHP", stripped):
            vendor = 1
            continue
        if vendor and re.match(r"`(else|endif)", stripped):
            vendor = 0
            continue
        if vendor or stripped.endswith("\\") or not stripped:
            continue
        if SKIP_START.match(text) and not IF_HEAD.match(text):
            continue
        if DECLARATION.match(text) and not ASSIGN.match(text):
            continue
        if "$" in re.sub(r"\$(signed|unsigned|clog2|bits)", "", text) or "//" in text:
            continue
        if RESET_IF.search(text) or TABLE_ITEM.match(text) or ENUM_ITEM.match(text):
            continue
        if re.search(r"begin\s*:|\bunused_", text):
            continue
        ops = [op for op in OPERATORS if apply(op, text) not in (None, text)]
        if ops:
            kind = "control" if CONTROL.search(text) else "data"
            yield number, kind, text


def main():
    command = sys.argv[1]
    if command == "candidates":
        for path in sys.argv[2:]:
            for number, kind, _ in candidate_lines(path):
                print(f"{kind} {path}:{number}")
    elif command == "ops":
        text = sys.stdin.read().rstrip("\n")
        print(" ".join(op for op in OPERATORS if apply(op, text) not in (None, text)))
    elif command == "apply":
        text = sys.stdin.read().rstrip("\n")
        print(apply(sys.argv[2], text).strip())
    elif command == "patch":
        # Replace the line whose text matches old. The hint must name the line exactly where the text
        # stands more than once, because a hint that has drifted would pick another occurrence.
        path, hint, old, new = sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
        lines = open(path, encoding="utf-8").read().split("\n")
        hits = [i for i, text in enumerate(lines) if text.strip() == old]
        if not hits:
            print(f"line gone: {old}")
            sys.exit(2)
        if len(hits) > 1 and hint - 1 not in hits:
            print(f"line hint off: the text stands on lines {', '.join(str(i + 1) for i in hits)}, not on {hint}")
            sys.exit(3)
        index = hits[0] if len(hits) == 1 else hint - 1
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new
        open(path, "w", encoding="utf-8").write("\n".join(lines))
        print(index + 1)
    else:
        sys.exit(f"unknown command {command}")


if __name__ == "__main__":
    main()
